import os
from collections import Counter
from dataclasses import dataclass, field

from dv.model.codec import (
    TYPE_DATA,
    TYPE_NAK,
    TYPE_RNR,
    TYPE_SACK,
    TYPE_SKIP,
    TYPE_TCLOSE,
    TYPE_NAMES,
)
from dv.common.runner import BUILD
from dv.model.scoreboard import unwrap
from dv.model.silence import SilenceModel

STAT_NAMES = (
    "events accepted", "events dropped", "copies", "empty bitmaps", "packets closed",
    "data sent", "retransmissions", "control sent", "flits sent", "packets received",
    "flits received", "rx CRC", "rx length", "rx type", "rx field",
    "rx destination", "rx source", "rx duplicate", "rx epoch", "rx outside window",
    "rx no room", "packets accepted", "events delivered", "late events", "ECC corrected",
    "ECC uncorrectable", "timeouts", "NAKs received", "SACKs received", "NAKs sent",
    "SACKs sent", "tick-closes sent", "tick-closes received", "ticks released", "ticks with error",
    "RNRs sent", "RNRs received", "stream failures", "events dropped on failed streams",
    "SKIPs sent", "SKIPs received", "pair restarts by resync", "packets from failed peers",
    "expiries while paused", "endpoints failed for silence",
)
NUM_STATS = len(STAT_NAMES)

RX_DUPLICATE = 17
RX_EPOCH = 18
RX_WINDOW = 19
RX_NO_ROOM = 20
PACKETS_ACCEPTED = 21
TIMEOUTS = 26
RETRANSMISSIONS = 6
RNRS_RECEIVED = 36
PAIR_RESTARTS = 41
PAUSED_EXPIRIES = 43
PACKETS_CLOSED = 4
STREAM_FAILURES = 37
FAILED_STREAM_DROPS = 38
SILENT_ENDPOINTS = 44

# flit kinds of the goodput report
KIND_NEW = "new data"
KIND_RETX = "retransmission"


@dataclass
class Port:
    """What the wire showed at the router port of one instance."""

    sent: Counter = field(default_factory=Counter)  # packets from it by type
    sent_flits: Counter = field(default_factory=Counter)  # flits from it by kind
    new_data: int = 0
    retx_data: int = 0
    new_events: int = 0
    received: Counter = field(default_factory=Counter)  # intact packets to it by type
    received_packets: int = 0
    received_flits: int = 0
    bad: int = 0
    accepted: set = field(default_factory=set)  # data packets to it, by (src, core, index)
    nak_named: int = 0
    sink_flits: int = 0  # flits from it to endpoints without an instance

    def snapshot(self):
        return dict(sent=Counter(self.sent), sent_flits=Counter(self.sent_flits),
                    new_data=self.new_data, retx_data=self.retx_data, new_events=self.new_events,
                    received=Counter(self.received), received_packets=self.received_packets,
                    bad=self.bad)


class WireCount:
    """Packet and flit counts per instance, from the router's view of both link ports."""

    def __init__(self, env):
        self.env = env
        self.ports = {ep: Port() for ep in env.sides}

    def attach(self, router):
        # ahead of the scoreboard, which moves a stream's next new sequence on
        router.on_sent.insert(0, self.packet_sent)
        router.on_arrived.append(self.packet_arrived)

    def packet_sent(self, src, pkt, cycle):
        port = self.ports.get(src)
        if port is None:
            return
        port.sent[pkt.ptype] += 1
        if pkt.header.get("dst") in self.env.router.sinks:
            port.sink_flits += len(pkt.flits)
        if pkt.ptype == TYPE_DATA and not pkt.errors:
            h = pkt.header
            st = self.env.scoreboard.stream(src, h["core"], h["dst"])
            if unwrap(h["seq"], st.next_new) < st.next_new:
                port.retx_data += 1
                port.sent_flits[KIND_RETX] += len(pkt.flits)
            else:
                port.new_data += 1
                port.new_events += len(pkt.events)
                port.sent_flits[KIND_NEW] += len(pkt.flits)
        else:
            port.sent_flits[TYPE_NAMES.get(pkt.ptype, f"type {pkt.ptype}")] += len(pkt.flits)

    def packet_arrived(self, dst, pkt, cycle):
        port = self.ports.get(dst)
        if port is None:
            return
        port.received_packets += 1
        port.received_flits += len(pkt.flits)
        if pkt.errors:
            port.bad += 1
            return
        port.received[pkt.ptype] += 1
        h = pkt.header
        if pkt.ptype == TYPE_DATA:
            st = self.env.scoreboard.stream(h["src"], h["core"], dst)
            port.accepted.add((h["src"], h["core"], unwrap(h["seq"], st.next_new)))
        elif pkt.ptype == TYPE_NAK:
            port.nak_named += 1 + bin(pkt.body["bitmap"]).count("1")

    def flits_sent(self, ep):
        return sum(self.ports[ep].sent_flits.values())

    def flits_to_instances(self, ep):
        return self.flits_sent(ep) - self.ports[ep].sink_flits


def tick_before(a, b):
    """True when tick a lies before tick b within half the tick space."""
    return 1 <= (b - a) % 65536 <= 32767


class PauseLog:
    """RNRs that reached one endpoint intact, as (edge, pause, release tick T), from the router's
    view, with the T that the endpoint keeps from them."""

    def __init__(self, router, ep):
        self.ep = ep
        self.rnrs = []
        router.on_arrived.append(self.arrived)

    def arrived(self, dst, pkt, edge):
        if dst == self.ep and pkt.ptype == TYPE_RNR and not pkt.errors:
            self.rnrs.append((edge, pkt.body["pause"], pkt.body.get("release_tick", 0)))

    def spans(self, lead, tail=0):
        """Spans [start, end) in which the endpoint is paused for certain, each from lead cycles
        after its RNR to tail cycles after the pause ends; an RNR that arrives inside a span
        extends it."""
        spans = []
        for edge, pause, _ in sorted(self.rnrs):
            start, end = edge + lead, edge + pause + tail
            if spans and start <= spans[-1][1]:
                spans[-1][1] = max(spans[-1][1], end)
            elif start < end:
                spans.append([start, end])
        return spans

    def raises(self, quiet):
        """Per RNR in arrival order: (edge, T kept before it or None, T kept after it, end of the
        pause in force after it). The kept T is never lowered and is forgotten quiet cycles after
        the pause ends."""
        found = []
        kept, end = None, None
        for edge, pause, release in sorted(self.rnrs):
            if end is not None and edge >= end + quiet:
                kept = None
            before = kept
            if kept is None or not tick_before(release, kept):
                kept = release
            end = max(end or 0, edge + pause)
            found.append((edge, before, kept, end))
        return found

    def kept_release(self, cycle, quiet):
        """The T kept at cycle from the RNRs that arrived by then, or None."""
        kept = None
        for edge, _, after, end in self.raises(quiet):
            if edge > cycle:
                break
            kept = after if cycle < end + quiet else None
        return kept

    def exempt(self, cycle, emit_tick, quiet):
        kept = self.kept_release(cycle, quiet)
        return kept is not None and tick_before(emit_tick, kept)


class RnrRecord:
    """RNRs sent by one endpoint, (cycle at its link port, destination, T), for the check of T
    against the release tick that its delivery port shows."""

    def __init__(self, router, ep):
        self.ep = ep
        self.sent = []
        router.on_sent.append(self.packet_sent)

    def packet_sent(self, src, pkt, cycle):
        if src == self.ep and pkt.ptype == TYPE_RNR and not pkt.errors:
            self.sent.append((cycle, pkt.header["dst"], pkt.body.get("release_tick", 0)))

    def errors(self, delivered_at, allowance):
        """RNRs whose T is not the release tick of some cycle within allowance cycles before they
        left. Ticks whose delivery began before that cycle lie before T, and tick T itself was not
        delivered yet."""
        found = []
        started = sorted((time, tick) for tick, time in delivered_at.items())
        for cycle, dst, release in self.sent:
            built = cycle - allowance
            done = [tick for time, tick in started if time <= built]
            if done and not tick_before(done[-1], release):
                found.append(f"RNR to {dst} at {cycle} carries T {release}, tick {done[-1]} was "
                             f"delivered from {delivered_at[done[-1]]}")
            elif release in delivered_at and delivered_at[release] < built:
                found.append(f"RNR to {dst} at {cycle} carries T {release}, delivered from "
                             f"{delivered_at[release]}")
        return found


def expected(env, ep):
    """Exact values of the counters of one instance that the model and the wire fix."""
    side = env.sides[ep]
    model = side.model
    port = env.wire.ports[ep]
    want = {
        0: model.transfers,
        1: sum(sum(d.values()) for d in model.drops.values()),
        2: model.copies,
        3: model.empty_maps,
        4: port.new_data,
        5: port.new_data + port.retx_data,
        6: port.retx_data,
        7: sum(n for kind, n in port.sent.items() if kind != TYPE_DATA),
        8: env.wire.flits_sent(ep),
        9: port.received_packets - port.bad,
        10: port.received_flits,
        # a flipped bit always breaks the CRC, which is checked first
        11: port.bad,
        PACKETS_ACCEPTED: len(port.accepted),
        22: env.scoreboard.delivered[ep],
        27: port.received[TYPE_NAK],
        28: port.received[TYPE_SACK],
        29: port.sent[TYPE_NAK],
        30: port.sent[TYPE_SACK],
        31: port.sent[TYPE_TCLOSE],
        32: port.received[TYPE_TCLOSE],
        33: len(env.scoreboard.delivered_ticks[ep]),
        34: len(env.scoreboard.error_ticks[ep]),
        35: port.sent[TYPE_RNR],
        36: port.received[TYPE_RNR],
        39: port.sent[TYPE_SKIP],
        40: port.received[TYPE_SKIP],
    }
    for index in (12, 13, 14, 15, 16, RX_EPOCH, RX_WINDOW, 23, 24, 25, 37, 38, 41, 42,
                  SILENT_ENDPOINTS):
        want[index] = 0
    # endpoints without an instance never acknowledge: each spell of silence fails the endpoint
    # and the streams that had packets for it, and the copies accepted on those streams after
    # the failure are dropped
    for sink in env.router.sinks.values():
        model = SilenceModel(env.silence_timeout[ep])
        accepted = env.scoreboard.sink_accepted.get((ep, sink.ep), [])
        spells = model.from_sink(sink, ep, env.cycle, accepted)[0] if model.timeout else []
        want[SILENT_ENDPOINTS] += len(spells)
        for spell in spells:
            want[STREAM_FAILURES] += len(spell.cores)
            want[FAILED_STREAM_DROPS] += sum(1 for cycle, core in accepted
                                             if core in spell.cores and cycle >= spell.end)
    # whether a packet that closes on a failed stream counts as closed is not specified, and
    # packets held for a pair that is down have closed but are not on the wire
    never_up = any(not sink.answer_resync for sink in env.router.sinks.values())
    if want[FAILED_STREAM_DROPS] or never_up:
        want[PACKETS_CLOSED] = None
    # packets sent again at the end of an RNR pause are not retransmissions, which the wire
    # cannot tell apart, so the count is only bounded then
    if port.received[TYPE_RNR]:
        del want[RETRANSMISSIONS]
    return want


def compare(env, ep, stats, overrides=None, before=None):
    """Failures of one instance's counters against the model, as messages.

    before holds the expected values taken before the counters were read. Traffic to an
    endpoint that never acknowledges does not stop, so a counter then may lie anywhere between
    the value expected before its read and the one expected after it."""
    port = env.wire.ports[ep]
    want = expected(env, ep)
    want.update(overrides or {})
    low = dict(want if before is None else before)
    low.update(overrides or {})
    failures = []
    for index, value in sorted(want.items()):
        if value is None:
            continue
        least = low.get(index, value)
        least = value if least is None else least
        if not min(least, value) <= stats[index] <= max(least, value):
            span = f"{value}" if least == value else f"{least} to {value}"
            failures.append(f"STAT[{index}] ({STAT_NAMES[index]}) reads {stats[index]}, "
                            f"expected {span}")
    if want.get(PACKETS_CLOSED, 0) is None and stats[PACKETS_CLOSED] < port.new_data:
        failures.append(f"STAT[4] (packets closed) reads {stats[PACKETS_CLOSED]}, below the "
                        f"{port.new_data} new data packets on the wire")
    if RETRANSMISSIONS not in want and stats[RETRANSMISSIONS] > port.retx_data:
        failures.append(f"STAT[6] (retransmissions) reads {stats[RETRANSMISSIONS]}, at most "
                        f"{port.retx_data} repeated sequences")

    # every intact data packet that was not accepted is a duplicate or was refused
    classed = sum(stats[i] for i in (RX_DUPLICATE, RX_EPOCH, RX_WINDOW, RX_NO_ROOM))
    refused = port.received[TYPE_DATA] - len(port.accepted)
    if classed != refused:
        failures.append(f"STAT[17] + STAT[18] + STAT[19] + STAT[20] read {classed}, expected "
                        f"{refused} (intact data packets in less packets accepted)")
    record = getattr(env, "counters", None)
    if record is not None:
        failures += _timed_counters(env, ep, stats, want, record, refused)

    # a retransmission follows an expiry or a NAK that names it; an expiry in or just after a
    # pause still sends an exempt packet at U, and counts in 43
    expiries = stats[TIMEOUTS] + stats[PAUSED_EXPIRIES]
    if expiries < stats[RETRANSMISSIONS] - port.nak_named:
        failures.append(f"STAT[26] + STAT[43] (expiries) read {expiries}, below the "
                        f"{stats[RETRANSMISSIONS]} retransmissions less {port.nak_named} "
                        f"packets named by NAKs")
    # expiries in or just after a pause, or just after a pair came up again, count in 43 instead
    # of 26, so only an RNR or a pair restart allows them
    # a pair that never came up holds its streams as a pause does
    never_up = any(not sink.answer_resync for sink in env.router.sinks.values())
    if (stats[PAUSED_EXPIRIES] and not stats[RNRS_RECEIVED] and not stats[PAIR_RESTARTS]
            and not never_up):
        failures.append(f"STAT[43] (expiries while paused) reads {stats[PAUSED_EXPIRIES]} "
                        f"without an RNR received or a pair restart")
    return failures


def _timed_counters(env, ep, stats, want, record, refused):
    """STAT[17], STAT[20], STAT[26] and STAT[43] against the bounds that the times at the
    link ports allow; a bound with equal ends is an exact figure."""
    port = env.wire.ports[ep]
    failures = []
    if record.restarted:
        env.log.info(f"{ep}: STAT[17], STAT[20], STAT[26] and STAT[43] not bounded, a pair "
                     f"restarted its sequences")
        return failures
    known = [want.get(i) for i in (RX_EPOCH, RX_WINDOW)]
    if None not in known and want.get(RX_DUPLICATE, 0) is not None \
            and want.get(RX_NO_ROOM, 0) is not None:
        duplicates = record.duplicates(ep)
        classed = refused - sum(known)
        duplicates.high = min(duplicates.high, classed)
        env.log.info(f"{ep}: STAT[17] bounds {duplicates}, STAT[17] + STAT[20] {classed}")
        _note_bounds(env, ep, 17, stats[RX_DUPLICATE], duplicates)
        if not duplicates.holds(stats[RX_DUPLICATE]):
            failures.append(f"STAT[17] (rx duplicate) reads {stats[RX_DUPLICATE]}, expected "
                            f"{duplicates}")
        if not port.sent[TYPE_RNR] and stats[RX_NO_ROOM]:
            failures.append(f"STAT[20] (rx no room) reads {stats[RX_NO_ROOM]} with no RNR sent")
    never_up = any(not sink.answer_resync for sink in env.router.sinks.values())
    quiet = not port.received[TYPE_RNR] and not stats[PAIR_RESTARTS] and not never_up
    if quiet and want.get(TIMEOUTS, 0) is not None:
        expiries = record.expiries(ep, record.base_timeout[ep], stats[STREAM_FAILURES])
        env.log.info(f"{ep}: STAT[26] bounds {expiries}")
        _note_bounds(env, ep, 26, stats[TIMEOUTS], expiries)
        if not expiries.holds(stats[TIMEOUTS]):
            failures.append(f"STAT[26] (timeouts) reads {stats[TIMEOUTS]}, expected {expiries}")
        if stats[PAUSED_EXPIRIES]:
            failures.append(f"STAT[43] (expiries while paused) reads {stats[PAUSED_EXPIRIES]} "
                            f"without an RNR received or a pair restart")
    return failures


def _note_bounds(env, ep, index, value, bounds):
    """One line per bounded counter in build/results/counter_bounds.txt, to tell from a run
    where a bound was exact."""
    test = os.environ.get("COCOTB_TEST_FILTER") or os.environ.get("COCOTB_TEST_MODULES", "")
    line = (f"{test} seed {env.seed} cycle {env.cycle} endpoint {ep}: STAT[{index}] {value}, "
            f"bounds {bounds}{' (exact)' if bounds.exact else ''}\n")
    path = BUILD / "results" / "counter_bounds.txt"
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("a") as out:
        out.write(line)
