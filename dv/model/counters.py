"""Receive classes and expiries bounded by the times at both link ports."""

from collections import defaultdict
from dataclasses import dataclass

from dv.model.codec import (SEQ_MOD, TYPE_DATA, TYPE_NAK, TYPE_RNR, TYPE_RS_REQ, TYPE_SACK,
                            seq_sub)
from dv.model.refmodel import WINDOW

REG_BASE_TIMEOUT = 0x030
BASE_TIMEOUT_RESET = 1024

# cycles between an acknowledgment at the link port and the timer that it restarts, with the
# eight-cycle slots of the timer wheel on top
TIMER_ALLOWANCE = 64


def near(seq, last):
    """Absolute index of a 16-bit sequence taken nearest to index last."""
    diff = seq_sub(seq, last % SEQ_MOD)
    if diff >= SEQ_MOD // 2:
        diff -= SEQ_MOD
    return last + diff


@dataclass
class Bounds:
    low: int
    high: int

    @property
    def exact(self):
        return self.low == self.high

    def holds(self, value):
        return self.low <= value <= self.high

    def __str__(self):
        return f"{self.low}" if self.exact else f"{self.low} to {self.high}"


class Sequences:
    """Absolute indices of one stream's 16-bit sequences, in the order they were seen."""

    def __init__(self):
        self.last = 0

    def index(self, seq):
        value = near(seq, self.last)
        self.last = max(self.last, value)
        return value


class CounterRecord:
    def __init__(self, env):
        self.env = env
        self.numbers = defaultdict(Sequences)  # (src, core, dst)
        self.arrivals = defaultdict(list)  # (src, core, dst) -> (time, index) intact data in
        self.covers = defaultdict(list)  # (src, core, dst) -> (time, E, bitmap) sent by dst
        self.rnrs = defaultdict(list)  # (receiver, sender) -> times the receiver sent an RNR
        self.sends = defaultdict(list)  # (src, core, dst) -> (time, index) data out of src
        self.naks = defaultdict(list)  # (src, core, dst) -> (time, E, bitmap) NAKs into src
        self.acks = defaultdict(list)  # (src, core, dst) -> (time, E, bitmap) acks into src
        self.accepted_at = {}  # (src, event) -> cycle
        self.copies = defaultdict(list)  # (src, core, dst) -> (cycle, copy) as accepted
        self.base_timeout = {ep: BASE_TIMEOUT_RESET for ep in env.sides}
        self.dropped = {}  # (src, core, dst) -> (since, until) of arrivals a lost context drops
        # a resync request after the first data packet restarts sequences that the record
        # cannot tell from the old ones
        self.restarted = False
        self.attach()

    def attach(self):
        env = self.env
        env.router.on_sent.append(self.packet_sent)
        env.router.on_arrived.append(self.packet_arrived)
        take = env.scoreboard.accepted

        def accepted(ep, result):
            take(ep, result)
            for dst, event in result.copies:
                self.accepted_at[(ep, event)] = env.cycle
                self.copies[(ep, result.port, dst)].append((env.cycle, event))

        env.scoreboard.accepted = accepted

        # one snoop per side, which feeds the record of the current life
        for side in env.sides.values():
            if getattr(side, "counter_record", None) is None:
                write = side.write

                async def snooped(addr, value, side=side, write=write):
                    if addr == REG_BASE_TIMEOUT:
                        side.counter_record.base_timeout[side.ep] = value & 0xFFFF
                    return await write(addr, value)

                side.write = snooped
            side.counter_record = self

    # wire hooks
    def packet_sent(self, src, pkt, time):
        h = pkt.header
        if pkt.ptype == TYPE_RS_REQ and self.sends:
            self.restarted = True
        if pkt.ptype == TYPE_DATA:
            key = (src, h["core"], h["dst"])
            self.sends[key].append((time, self.numbers[key].index(h["seq"]), tuple(pkt.events)))
            if h["ack_valid"] and not pkt.errors:
                self.covers[(h["dst"], h["ack_core"], src)].append((time, h["ack_seq"], 0))
        elif pkt.errors:
            return
        elif pkt.ptype == TYPE_SACK:
            self.covers[(h["dst"], pkt.body["core"], src)].append(
                (time, pkt.body["seq"], pkt.body["bitmap"]))
        elif pkt.ptype == TYPE_NAK:
            # a NAK names the first missing sequence, so it covers every one before it
            self.covers[(h["dst"], pkt.body["core"], src)].append((time, pkt.body["seq"], 0))
        elif pkt.ptype == TYPE_RNR:
            self.rnrs[(src, h["dst"])].append(time)

    def packet_arrived(self, dst, pkt, time):
        if pkt.errors:
            return
        h = pkt.header
        if pkt.ptype == TYPE_DATA:
            key = (h["src"], h["core"], dst)
            self.arrivals[key].append((time, self.numbers[key].index(h["seq"])))
            if h["ack_valid"]:
                self.acks[(dst, h["ack_core"], h["src"])].append((time, h["ack_seq"], 0))
        elif pkt.ptype == TYPE_SACK:
            key = (dst, pkt.body["core"], h["src"])
            self.acks[key].append((time, pkt.body["seq"], pkt.body["bitmap"]))
        elif pkt.ptype == TYPE_NAK:
            key = (dst, pkt.body["core"], h["src"])
            self.naks[key].append((time, pkt.body["seq"], pkt.body["bitmap"]))
            self.acks[key].append((time, pkt.body["seq"], 0))

    def failed_drops(self, key, failed_at):
        """Bounds of the copies of a stream dropped after it failed: at least those accepted
        from the cycle its failure was seen, at most those that never left."""
        wire = self.env.scoreboard.wire
        copies = self.copies.get(key, [])
        low = sum(1 for cycle, _ in copies if cycle >= failed_at)
        high = sum(1 for _, event in copies if (key[2], event) not in wire)
        return Bounds(low, high)

    # receive classes
    def _covered(self, key):
        """First time each index was covered by an acknowledgment that the receiver sent."""
        numbers = self.numbers[key]
        first = {}
        top = 0
        for time, ack, bitmap in self.covers[key]:
            upto = near(ack, numbers.last)
            for index in range(top, upto):
                first.setdefault(index, time)
            top = max(top, upto)
            for i in range(WINDOW):
                if bitmap >> i & 1:
                    first.setdefault(upto + 1 + i, time)
        return first

    def duplicates(self, ep):
        """Bounds of the arrivals at ep that were duplicates, among those that were duplicates
        or refused for room. Each packet is accepted at one arrival. A later arrival is a
        duplicate, and so is one at or after the first acknowledgment that covers the packet. An
        arrival can only have been refused when an RNR to its sender left after it, so the
        arrivals that follow one that could not have been refused are duplicates as well."""
        low = high = 0
        for key, arrivals in self.arrivals.items():
            src, _, dst = key
            if dst != ep:
                continue
            covered = self._covered(key)
            since, until = self.dropped.get(key, (None, None))
            if since is not None:
                arrivals = [(t, i) for t, i in arrivals if not since <= t < until]
            last_rnr = max(self.rnrs.get((ep, src), [-1]))
            by_index = defaultdict(list)
            for time, index in arrivals:
                by_index[index].append(time)
            for index, times in by_index.items():
                high += len(times) - 1
                cover = covered.get(index)
                settled = False
                for time in sorted(times):
                    if settled or (cover is not None and time >= cover):
                        low += 1
                    if time > last_rnr:
                        settled = True
        return Bounds(low, high)

    # expiries
    def expiries(self, ep, base_timeout, failures):
        """Bounds of the expiries of ep's streams that counted, with no RNR and no restart.

        A retransmission that no NAK explains follows an expiry. A NAK explains one when it
        names the packet and arrived after the packet's previous send. An expiry sends the
        packet at U, so a retransmission that a NAK explains followed an expiry only when every
        packet before it had been acknowledged at the link port by then and the timer could have
        run out. At most, each failure
        took one expiry that sent nothing, and an expiry sent nothing where an acknowledgment
        moved U when the timer could have run out, or where the packet at U left for the first
        time when it could have."""
        low = high = 0
        for key, sends in self.sends.items():
            src, core, dst = key
            if src != ep:
                continue
            named = defaultdict(list)
            for time, first, bitmap in self.naks.get(key, []):
                start = near(first, self.numbers[key].last)
                named[start].append(time)
                for i in range(WINDOW):
                    if bitmap >> i & 1:
                        named[start + 1 + i].append(time)
            first_send = {}
            last_send = {}
            events = {}
            oldest = self._oldest_before(key)
            for time, index, carried in sends:
                if index in last_send:
                    if not any(last_send[index] < t <= time for t in named.get(index, [])):
                        low += 1
                        high += 1
                    elif index <= oldest(time) and self._could_expire(
                            time, oldest.moved(), self._closed_after(src, events.get(index, ())),
                            base_timeout):
                        high += 1
                else:
                    first_send[index] = time
                    events[index] = carried
                last_send[index] = time
            high += self._silent_expiries(key, first_send, events, base_timeout)
        return Bounds(low, high + failures)

    def _oldest_before(self, key):
        """U as the acknowledgments that reached the link port by a cycle leave it, for cycles
        asked in rising order."""
        numbers = self.numbers[key]
        acks = sorted(self.acks.get(key, []))
        acked = set()
        state = {"next": 0, "oldest": min((i for _, i, _ in self.sends.get(key, [])), default=0)}

        def oldest(time):
            while state["next"] < len(acks) and acks[state["next"]][0] <= time:
                when, ack, bitmap = acks[state["next"]]
                upto = near(ack, numbers.last)
                acked.update(range(state["oldest"], upto))
                for i in range(WINDOW):
                    if bitmap >> i & 1:
                        acked.add(upto + 1 + i)
                state["next"] += 1
                if state["oldest"] in acked:
                    state["moved"] = when
                while state["oldest"] in acked:
                    state["oldest"] += 1
            return state["oldest"]

        # the cycle at which an acknowledgment last moved U, as of the last call
        oldest.moved = lambda: state.get("moved")
        return oldest

    def _closed_after(self, src, events):
        """A packet closes after its last copy was accepted."""
        times = [self.accepted_at.get((src, e)) for e in events]
        return max((t for t in times if t is not None), default=None)

    def _silent_expiries(self, key, first_send, events, base_timeout):
        src = key[0]
        numbers = self.numbers[key]

        def closed_after(index):
            return self._closed_after(src, events.get(index, ()))

        acked = set()
        oldest = min(first_send, default=0)
        restarted = None
        count = 0
        candidates = sorted([(t, 0, ack, bitmap) for t, ack, bitmap in self.acks.get(key, [])]
                            + [(t, 1, index, 0) for index, t in first_send.items()])
        for time, kind, value, bitmap in candidates:
            if kind == 1:
                if value == oldest and self._could_expire(time, restarted, closed_after(oldest),
                                                          base_timeout):
                    count += 1
                continue
            upto = near(value, numbers.last)
            acked.update(range(oldest, upto))
            for i in range(WINDOW):
                if bitmap >> i & 1:
                    acked.add(upto + 1 + i)
            if oldest not in acked or oldest not in first_send:
                continue
            if self._could_expire(time, restarted, closed_after(oldest), base_timeout):
                count += 1
            while oldest in acked and oldest in first_send:
                oldest += 1
            restarted = time
        return count

    @staticmethod
    def _could_expire(time, restarted, closed, base_timeout):
        start = max(t for t in (restarted, closed, 0) if t is not None)
        return time + TIMER_ALLOWANCE >= start + base_timeout
