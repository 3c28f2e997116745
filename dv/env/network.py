import heapq
import random
from collections import deque
from dataclasses import dataclass, field

from dv.model.codec import (
    TYPE_DATA,
    TYPE_RS_ACK,
    TYPE_RS_REQ,
    VC_CTRL,
    VC_DATA,
    decode,
    encode_ctrl,
    get_bits,
)

BLOCK_BUFFER = (32, 16)
NORMAL_CREDITS = (32, 16)
MINIMUM_CREDITS = (8, 5)


@dataclass
class ChannelFaults:
    """Per virtual channel behaviour of the network. Probabilities are per packet, except
    corrupt_flit, which corrupts a packet with the chance that any of its flits is hit."""

    delay: int = 4
    jitter: int = 0
    drop: float = 0.0
    corrupt: float = 0.0
    corrupt_flit: float = 0.0
    reorder: float = 0.0
    reorder_delay: int = 200

    @property
    def lossless(self):
        return self.drop == 0 and self.corrupt == 0 and self.corrupt_flit == 0

    def corrupt_chance(self, flits):
        return 1 - (1 - self.corrupt) * (1 - self.corrupt_flit) ** flits


@dataclass
class ChosenDrop:
    """Drop the data packets of one stream with one sequence, count times."""

    src: int
    dst: int
    core: int
    seq: int
    count: int = 1
    cycles: list = field(default_factory=list)  # cycles at which a copy was dropped


@dataclass
class PortIn:
    link_down: int = 1
    tx_valid: int = 0
    tx_vc: int = 0
    tx_last: int = 0
    tx_flit: int = 0
    rx_credit: int = 0


@dataclass
class PortOut:
    rx_valid: int = 0
    rx_vc: int = 0
    rx_last: int = 0
    rx_flit: int = 0
    tx_credit: int = 0


@dataclass
class Transit:
    ready: int
    serial: int
    src: int
    dst: int
    vc: int
    flits: list
    packet: object = None

    def __lt__(self, other):
        return (self.ready, self.serial) < (other.ready, other.serial)


@dataclass
class Port:
    ep: int
    down: bool = True
    inbound: list = field(default_factory=lambda: [deque(), deque()])
    assembling: list = field(default_factory=lambda: [[], []])
    credit_return: list = field(default_factory=lambda: [0, 0])
    credits: list = field(default_factory=lambda: [0, 0])
    waiting: list = field(default_factory=lambda: [[], []])
    sending: list = field(default_factory=lambda: [None, None])
    sent_flits: list = field(default_factory=lambda: [0, 0])
    taken_flits: list = field(default_factory=lambda: [0, 0])
    lagging: list = field(default_factory=list)  # (cycle, vc) of credits returned late


class SilentEndpoint:
    """An endpoint without an instance behind it. It takes every packet sent to it, and the
    router returns the credits as for any other port, but it never sends a SACK, NAK, RNR,
    tick-close, TC_ACK or SKIP_ACK.

    With answer_resync set it answers each RS_REQ with an RS_ACK by the answer rule of an
    endpoint that has no request of its own open and has never been up, so that the pair comes
    up at the requester; otherwise it does not answer that either.
    """

    def __init__(self, ep, epoch=0, answer_resync=False, delay=4):
        self.ep = ep
        self.epoch = epoch
        self.answer_resync = answer_resync
        self.delay = delay
        self.packets = []  # (cycle, src, packet) of every intact packet taken
        self.bad = 0
        self.answers = []  # (cycle, dst, reset id, epoch) of every RS_ACK sent

    def take(self, router, src, pkt, cycle):
        if pkt.errors:
            self.bad += 1
            return
        self.packets.append((cycle, src, pkt))
        if pkt.ptype == TYPE_RS_REQ and self.answer_resync:
            body = pkt.body
            if body["kept"] or src > self.ep:
                epoch = body["new_epoch"]
            else:
                epoch = self.epoch
            flits = encode_ctrl(TYPE_RS_ACK, src, self.ep, epoch, reset_id=body["reset_id"],
                                new_epoch=epoch, kept=1)
            router.send_from(self.ep, src, VC_CTRL, flits, cycle + self.delay)
            self.answers.append((cycle, src, body["reset_id"], epoch))

    def data(self, src=None):
        """(cycle, src, packet) of the data packets taken, from src or from anyone."""
        return [(c, s, p) for c, s, p in self.packets
                if p.ptype == TYPE_DATA and (src is None or s == src)]

    def of_type(self, ptype, src=None):
        return [(c, s, p) for c, s, p in self.packets
                if p.ptype == ptype and (src is None or s == src)]


class Router:
    """Router with one port per instance, routing by the header's dst field.

    step() takes what every instance shows at a clock edge and returns what the
    router drives until the next edge.
    """

    def __init__(self, endpoints, credits=NORMAL_CREDITS, faults=None, seed=1,
                 drain=1.0, interleave=True, flush_on_down=True):
        self.ports = {ep: Port(ep) for ep in endpoints}
        self.advertise = tuple(credits)
        self.faults = list(faults) if faults else [ChannelFaults(), ChannelFaults()]
        self.rng = random.Random(seed)
        self.drain = drain
        self.interleave = interleave
        self.flush_on_down = flush_on_down
        self.cycle = 0
        self.serial = 0
        self.errors = []
        self.on_sent = []
        self.on_arrived = []
        self.dropped = [0, 0]
        self.corrupted = [0, 0]
        self.discarded = 0
        self.chosen = []
        self.drop_if = []  # predicates (src, dst, packet, cycle) of packets to drop
        self.drop_rules = []  # predicates (src, dst, packet) of well-formed packets to drop
        self.bad_allowed = False  # a test expects damaged packets on a lossless network
        self.bad_seen = 0
        self.dropped_by_rule = 0
        self.sinks = {}  # endpoint -> SilentEndpoint
        self.held = set()  # (endpoint, vc) whose flits the router keeps, returning no credit
        self.credit_lag = {}  # vc -> (fewest, most) cycles by which its credits come back late

    def add_silent(self, endpoint):
        self.sinks[endpoint.ep] = endpoint
        return endpoint

    def send_from(self, src, dst, vc, flits, ready):
        """A packet from an endpoint without an instance, to arrive at ready or later."""
        self.serial += 1
        transit = Transit(ready, self.serial, src, dst, vc, list(flits), decode(flits, vc))
        heapq.heappush(self.ports[dst].waiting[vc], transit)

    def error(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")

    @property
    def lossless(self):
        return all(f.lossless for f in self.faults)

    def step(self, inputs, cycle=None):
        self.cycle = self.cycle + 1 if cycle is None else cycle
        outputs = {}
        for ep, port in self.ports.items():
            self._take(port, inputs.get(ep, PortIn()))
        for port in self.ports.values():
            if not port.down:
                self._drain(port)
                while port.lagging and port.lagging[0][0] <= self.cycle:
                    port.credit_return[heapq.heappop(port.lagging)[1]] += 1
        for ep, port in self.ports.items():
            outputs[ep] = self._give(port)
        return outputs

    def drop_data(self, src, dst, core, seq, count=1):
        """Drop the next count copies of data packet seq of stream (src, core, dst)."""
        rule = ChosenDrop(src, dst, core, seq % 65536, count)
        self.chosen.append(rule)
        return rule

    def _drop_chosen(self, src, dst, pkt):
        if pkt.ptype != TYPE_DATA or pkt.errors:
            return False
        h = pkt.header
        for rule in self.chosen:
            if len(rule.cycles) < rule.count and (rule.src, rule.dst, rule.core, rule.seq) == (
                    src, dst, h["core"], h["seq"]):
                rule.cycles.append(self.cycle)
                return True
        return False

    def idle(self, ignore_sinks=False):
        """Nothing in transit; with ignore_sinks, packets on their way to an endpoint without an
        instance do not count."""
        for port in self.ports.values():
            if any(port.waiting) or any(port.sending):
                return False
            for vc in (VC_DATA, VC_CTRL):
                if ignore_sinks:
                    if self._to_instances(port, vc):
                        return False
                elif port.inbound[vc] or port.assembling[vc]:
                    return False
        return True

    def _to_instances(self, port, vc):
        """True when a packet taken from the port on vc, complete or not, is not for a sink."""
        flits = [(flit, False) for flit in port.assembling[vc]] + list(port.inbound[vc])
        header = True
        for flit, last in flits:
            if header and get_bits(flit, 4, 6) not in self.sinks:
                return True
            header = bool(last)
        return False

    # from the instances
    def _take(self, port, inp):
        if inp.link_down:
            if inp.tx_valid:
                self.error(f"{port.ep}: flit sent while link_down_o is high")
            if inp.rx_credit:
                self.error(f"{port.ep}: credit returned while link_down_o is high")
            if not port.down:
                self._link_lost(port)
            return
        if port.down:
            port.down = False
            port.credit_return = list(self.advertise)
            port.credits = [0, 0]
            port.inbound = [deque(), deque()]
            port.assembling = [[], []]

        if inp.tx_valid:
            vc = inp.tx_vc
            if len(port.inbound[vc]) >= self.advertise[vc]:
                self.error(f"{port.ep}: flit on VC{vc} without a credit")
            port.inbound[vc].append((inp.tx_flit, inp.tx_last))
            port.taken_flits[vc] += 1

        for vc in (VC_DATA, VC_CTRL):
            if inp.rx_credit >> vc & 1:
                port.credits[vc] += 1
                if port.credits[vc] > BLOCK_BUFFER[vc]:
                    self.error(f"{port.ep}: more than {BLOCK_BUFFER[vc]} credits on VC{vc}")

    def _link_lost(self, port):
        # whole packets already taken still go on; a partly sent one is discarded
        for vc in (VC_DATA, VC_CTRL):
            while port.inbound[vc]:
                self._accept_flit(port, vc, *port.inbound[vc].popleft())
            if port.assembling[vc]:
                self.discarded += 1
            port.assembling[vc] = []
            port.sending[vc] = None
            if self.flush_on_down:
                self.discarded += len(port.waiting[vc])
                port.waiting[vc] = []
        if self.flush_on_down:
            for other in self.ports.values():
                for vc in (VC_DATA, VC_CTRL):
                    kept = [t for t in other.waiting[vc] if t.src != port.ep]
                    self.discarded += len(other.waiting[vc]) - len(kept)
                    heapq.heapify(kept)
                    other.waiting[vc] = kept
        port.down = True
        port.credits = [0, 0]
        port.credit_return = [0, 0]
        port.lagging = []

    def _drain(self, port):
        for vc in (VC_DATA, VC_CTRL):
            if (port.ep, vc) in self.held:
                continue
            if port.inbound[vc] and (self.drain >= 1.0 or self.rng.random() < self.drain):
                self._accept_flit(port, vc, *port.inbound[vc].popleft())
                if vc in self.credit_lag:
                    heapq.heappush(port.lagging, (self.cycle + self.rng.randint(*self.credit_lag[vc]), vc))
                else:
                    port.credit_return[vc] += 1

    def _accept_flit(self, port, vc, flit, last):
        port.assembling[vc].append(flit)
        if last:
            flits, port.assembling[vc] = port.assembling[vc], []
            self._packet_in(port.ep, vc, flits)

    def _packet_in(self, src, vc, flits):
        pkt = decode(flits, vc)
        for callback in self.on_sent:
            callback(src, pkt, self.cycle)
        if pkt.errors:
            self.bad_seen += 1
        if pkt.errors and self.lossless and not self.bad_allowed:
            self.error(f"{src}: {pkt}: {', '.join(pkt.errors)}")
        dst = get_bits(flits[0], 4, 6)
        if dst in self.sinks:
            self.sinks[dst].take(self, src, pkt, self.cycle)
            return
        if dst not in self.ports:
            self.error(f"{src}: {pkt} to endpoint {dst}, which has no port")
            return
        if self._drop_chosen(src, dst, pkt):
            return
        if any(rule(src, dst, pkt, self.cycle) for rule in self.drop_if):
            self.dropped[vc] += 1
            return
        if not pkt.errors and any(rule(src, dst, pkt) for rule in self.drop_rules):
            self.dropped_by_rule += 1
            return
        faults = self.faults[vc]
        if faults.drop and self.rng.random() < faults.drop:
            self.dropped[vc] += 1
            return
        if (faults.corrupt or faults.corrupt_flit) and self.rng.random() < faults.corrupt_chance(len(flits)):
            self.corrupted[vc] += 1
            flits = list(flits)
            k = self.rng.randrange(len(flits))
            flits[k] ^= 1 << self.rng.randrange(128)
        ready = self.cycle + faults.delay
        if faults.jitter:
            ready += self.rng.randint(0, faults.jitter)
        if faults.reorder and self.rng.random() < faults.reorder:
            ready += faults.reorder_delay
        self.serial += 1
        transit = Transit(ready, self.serial, src, dst, vc, list(flits), decode(flits, vc))
        heapq.heappush(self.ports[dst].waiting[vc], transit)

    # to the instances
    def _give(self, port):
        out = PortOut()
        if port.down:
            return out
        for vc in (VC_DATA, VC_CTRL):
            if port.credit_return[vc]:
                port.credit_return[vc] -= 1
                out.tx_credit |= 1 << vc

        ready = []
        for vc in (VC_CTRL, VC_DATA):
            if not port.credits[vc]:
                continue
            if port.sending[vc] is not None:
                ready.append(vc)
            elif port.waiting[vc] and port.waiting[vc][0].ready <= self.cycle:
                ready.append(vc)
        if not ready:
            return out
        if self.interleave and len(ready) > 1:
            vc = self.rng.choice(ready)
        else:
            busy = [v for v in ready if port.sending[v] is not None]
            vc = busy[0] if busy else ready[0]
        if port.sending[vc] is None:
            transit = heapq.heappop(port.waiting[vc])
            port.sending[vc] = [transit, 0]
        transit, index = port.sending[vc]
        out.rx_valid = 1
        out.rx_vc = vc
        out.rx_flit = transit.flits[index]
        out.rx_last = int(index == len(transit.flits) - 1)
        port.credits[vc] -= 1
        port.sent_flits[vc] += 1
        if out.rx_last:
            port.sending[vc] = None
            for callback in self.on_arrived:
                callback(port.ep, transit.packet, self.cycle + 1)
        else:
            port.sending[vc][1] = index + 1
        return out
