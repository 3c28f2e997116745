from collections import Counter, deque

from dv.model import codec

SEQ_MOD = codec.SEQ_MOD
TICK_MOD = codec.TICK_MOD
WINDOW = 32
TICK_AHEAD = 63
BLOCK_EVENTS = 16
ROB_BLOCKS = 512

ACK_CUM = 0
ACK_SACK = 1
ACK_NAK = 2

ERR_CRC = 6
ERR_LENGTH = 7
ERR_TYPE = 8
ERR_FIELD = 9
ERR_DEST = 10
ERR_SOURCE = 11
ERR_DUPLICATE = 12
ERR_EPOCH = 13
ERR_OUT_WINDOW = 14
ERR_ROB_FULL = 15

PARSER_CAUSES = (ERR_CRC, ERR_LENGTH, ERR_TYPE, ERR_FIELD, ERR_DEST, ERR_SOURCE)
CAUSE_NAMES = {
    ERR_CRC: "crc", ERR_LENGTH: "length", ERR_TYPE: "type", ERR_FIELD: "field",
    ERR_DEST: "destination", ERR_SOURCE: "source", ERR_DUPLICATE: "duplicate",
    ERR_EPOCH: "epoch", ERR_OUT_WINDOW: "window", ERR_ROB_FULL: "no room", None: "accepted",
}

# free blocks beyond the reserve below which a refusal is plausible, which covers
# the worst-case need of the packets admitted but not yet written
REFUSAL_SLACK = 96

# cycles the block is given for a control request, counted while the transmit side is ready
REQUEST_BOUND = 256


def seq_diff(a, b):
    return (a - b) % SEQ_MOD


def tick_newer(old, new):
    """True when new lies after old in 16-bit tick order."""
    diff = (new - old) % TICK_MOD
    return diff != 0 and diff < TICK_MOD // 2


class Context:
    """Expected sequence, received bitmap and what it still owes the sender."""

    def __init__(self, peer, core):
        self.peer = peer
        self.core = core
        self.expected = 0
        self.received = set()
        self.history = [(0, 0)]
        self.sack_index = -1
        self.sack_due = []
        self.unacked = []
        self.nak_due = None
        self.nak_seen = {}
        self.accepted = 0
        self.duplicates = 0
        self.refused = None
        self.trace = []

    def bitmap(self):
        bits = 0
        for seq in self.received:
            bits |= 1 << (seq_diff(seq, self.expected) - 1)
        return bits

    def classify(self, seq):
        distance = seq_diff(seq, self.expected)
        behind = 1 <= seq_diff(self.expected, seq) <= SEQ_MOD // 2
        if distance >= WINDOW and not behind:
            return ERR_OUT_WINDOW
        if behind or seq in self.received:
            return ERR_DUPLICATE
        return None

    def accept(self, seq):
        if seq == self.expected:
            self.expected = (self.expected + 1) % SEQ_MOD
            while self.expected in self.received:
                self.received.remove(self.expected)
                self.expected = (self.expected + 1) % SEQ_MOD
        else:
            self.received.add(seq)
        self.history.append((self.expected, self.bitmap()))
        self.accepted += 1

    def find_state(self, seq, bitmap):
        for index in range(len(self.history) - 1, self.sack_index - 1, -1):
            if index >= 0 and self.history[index] == (seq, bitmap):
                return index
        return None


class Receiver:
    """Receive contexts, tick tracker and reorder buffer as the specification has them."""

    def __init__(self, log, local_ep, epoch, peer_eps, sub_eps, num_cores, settings):
        self.log = log
        self.local_ep = local_ep
        self.epoch = epoch
        self.peer_eps = set(peer_eps)
        self.sub_eps = set(sub_eps)
        self.num_cores = num_cores
        self.settings = settings
        self.errors = []
        self.contexts = {}
        self.pending_data = deque()
        self.pending_parser = Counter()
        self.pending_causes = Counter()
        self.expected_acks = deque()
        self.expected_pb = deque()
        self.last_pb_given = {}
        self.offered = {}
        self.newest = {}
        self.waiting = {}
        self.judged = None
        self.requirement = {}
        self.tc_given = {}
        self.tc_due = {}
        self.tc_acked_expected = {}
        self.stored = Counter()
        self.expected_late = 0
        self.late_seen = 0
        self.delivered = Counter()
        self.next_delivery = None
        self.first_tick = None
        self.delivered_ticks = 0
        self.counts = Counter()
        self.dut_counts = Counter()
        self.rnr_due = {}
        self.check_rnr = True
        self.rnr_seen = Counter()
        self.rnr_mark = {}
        self.mark = 0

    def error(self, message):
        self.errors.append(message)
        self.log.error(message)

    def context(self, peer, core):
        key = (peer, core)
        if key not in self.contexts:
            self.contexts[key] = Context(peer, core)
        return self.contexts[key]

    # packets handed to the block

    def data_given(self, sent, packet, cycle):
        self.pending_data.append((sent, packet, cycle))
        ack = packet.fields.get("ack")
        if ack is not None:
            key = (packet.src, ack[0])
            required = self.last_pb_given.get(key) != ack[1]
            self.last_pb_given[key] = ack[1]
            stream = (ack[0] << self.settings["ep_bits"]) | packet.src
            self.expected_pb.append((stream, ack[1], required))

    def bad_given(self, cause, src):
        self.pending_parser[(cause, src)] += 1
        self.pending_causes[cause] += 1
        self.counts[cause] += 1

    def ctrl_given(self, packet, cycle):
        fields = packet.fields
        if fields.get("tc_ack") is not None:
            self.tc_acked_expected[packet.src] = fields["tc_ack"]
        if packet.kind in (codec.TYPE_SACK, codec.TYPE_NAK):
            kind = ACK_SACK if packet.kind == codec.TYPE_SACK else ACK_NAK
            stream = (fields["core"] << self.settings["ep_bits"]) | packet.src
            self.expected_acks.append((kind, stream, fields["seq"], fields["bitmap"]))
        elif packet.kind == codec.TYPE_TCLOSE:
            peer = packet.src
            tick = fields["tick"]
            self.tc_due[peer] = cycle
            self.tc_given[peer] = self._later(self.tc_given.get(peer), tick)
            waiting = self.waiting.get(peer)
            if ((peer not in self.newest or tick_newer(self.newest[peer], tick))
                    and (waiting is None or tick_newer(waiting[0], tick))):
                self.waiting[peer] = (tick, dict(fields["seqs"]))
            self.apply_closes()

    def judge(self, tick):
        """The tick now judged for closure, one before the next bin to be released."""
        self.judged = tick
        self.apply_closes()

    def apply_closes(self):
        """A tick-close waits while the one applied is for the judged tick or later."""
        for peer, (tick, seqs) in list(self.waiting.items()):
            applied = self.newest.get(peer)
            if applied is None or self.judged is None or tick_newer(applied, self.judged):
                del self.waiting[peer]
                self.newest[peer] = tick
                for core, seq in seqs.items():
                    self.requirement[(peer, core)] = seq

    @staticmethod
    def _later(old, tick):
        if old is None or tick_newer(old, tick):
            return tick
        return old

    # outcomes reported by the block

    def parser_drop(self, cause):
        if self.pending_causes[cause] <= 0:
            self.error(f"packet dropped for {CAUSE_NAMES.get(cause, cause)}, none expected")
            return
        self.pending_causes[cause] -= 1
        self.dut_counts[cause] += 1

    def parser_log(self, cause, src):
        key = (cause, src)
        if self.pending_parser[key] <= 0:
            self.error(f"error log entry {CAUSE_NAMES.get(cause, cause)} for src {src}, none expected")
            return
        self.pending_parser[key] -= 1

    def data_outcome(self, cause, mark, rel_tick, rob_free, reserve):
        self.mark = mark
        if not self.pending_data:
            self.error(f"outcome {CAUSE_NAMES.get(cause, cause)} with no data packet outstanding")
            return
        sent, packet, given = self.pending_data.popleft()
        ctx = self.context(sent.peer, sent.core)
        if packet.fields.get("epoch_override") is not None:
            expected = ERR_EPOCH
        else:
            expected = ctx.classify(sent.seq)
        self.dut_counts[cause if cause is not None else "accepted"] += 1
        label = f"packet peer {sent.peer} core {sent.core} seq {sent.seq}"
        if expected is not None:
            self.counts[expected] += 1
            if cause != expected:
                self.error(f"{label}: expected {CAUSE_NAMES[expected]}, seen {CAUSE_NAMES.get(cause, cause)}")
            if expected == ERR_DUPLICATE:
                ctx.duplicates += 1
                ctx.sack_due.append((len(ctx.history) - 1, mark, "duplicate"))
            return

        beyond = any(seq_diff(codec.event_tick(ev), rel_tick) > TICK_AHEAD
                     and not tick_newer(codec.event_tick(ev), rel_tick) for ev in sent.events)
        eligible = not tick_newer((rel_tick - 1) % TICK_MOD, sent.emit_tick % TICK_MOD)
        bins = len({codec.event_tick(ev) for ev in sent.events})
        need = bins + (len(sent.events) + BLOCK_EVENTS - 1) // BLOCK_EVENTS
        room = rob_free - (0 if eligible else reserve)
        if cause == ERR_ROB_FULL:
            self.counts[ERR_ROB_FULL] += 1
            if self.check_rnr:
                # a peer gets one RNR per pause, so a refusal inside the pause is answered when it ends
                due = mark
                last = self.rnr_mark.get(sent.peer)
                if last is not None and mark - last < self.settings["rnr_pause"]:
                    due = last + self.settings["rnr_pause"]
                self.rnr_due.setdefault(sent.peer, due)
            if not beyond and room >= REFUSAL_SLACK:
                self.error(f"{label}: refused with {rob_free} free blocks, reserve {reserve}, "
                           f"emit tick {sent.emit_tick % TICK_MOD}, release tick {rel_tick}")
            ctx.refused = (sent.seq, sent.emit_tick)
            return
        if cause is not None:
            self.error(f"{label}: expected accepted or no room, seen {CAUSE_NAMES.get(cause, cause)}")
            return
        if beyond:
            self.error(f"{label}: accepted with an event more than {TICK_AHEAD} ticks after "
                       f"release tick {rel_tick}")
        self.counts["accepted"] += 1
        sent.mark_accepted()
        self.log.debug("%s accepted", label)
        distance = seq_diff(sent.seq, ctx.expected)
        gap_at = ctx.expected
        ctx.accept(sent.seq)
        ctx.trace.append((sent.seq, mark))
        ctx.unacked.append((len(ctx.history) - 1, mark))
        self.offer_accept(sent.peer, sent.core)
        if distance > 0 and ctx.nak_due is None and gap_at not in ctx.nak_seen:
            ctx.nak_due = (gap_at, mark)
        for ev in sent.events:
            tick = codec.event_tick(ev)
            if self.next_delivery is not None and not tick_newer((self.next_delivery - 1) % TICK_MOD, tick):
                self.expected_late += 1
            else:
                self.stored[ev] += 1

    # acknowledgments and control requests offered to the transmit side

    def ack_out(self, kind, stream, seq, bitmap):
        if kind == ACK_CUM:
            while self.expected_pb:
                want_stream, want_seq, required = self.expected_pb.popleft()
                if (want_stream, want_seq) == (stream, seq):
                    return
                if required:
                    self.error(f"piggybacked acknowledgment stream {want_stream:#x} seq {want_seq} "
                               f"missing before stream {stream:#x} seq {seq}")
            self.error(f"piggybacked acknowledgment stream {stream:#x} seq {seq} not sent")
            return
        if not self.expected_acks:
            self.error(f"acknowledgment kind {kind} stream {stream:#x} seq {seq} not sent")
            return
        want = self.expected_acks.popleft()
        if want != (kind, stream, seq, bitmap):
            self.error(f"acknowledgment {(kind, stream, seq, hex(bitmap))}, expected "
                       f"{(want[0], want[1], want[2], hex(want[3]))}")

    def ctrl_out(self, ptype, peer, core, seq, bitmap, pause, cycle):
        """cycle is the clock count, used only for the NAK holdoff."""
        if ptype == codec.TYPE_RNR:
            self.rnr_seen[peer] += 1
            self.rnr_mark[peer] = self.mark
            if pause != self.settings["rnr_pause"]:
                self.error(f"RNR to peer {peer} pauses {pause} cycles, expected {self.settings['rnr_pause']}")
            self.rnr_due.pop(peer, None)
            return
        if (peer, core) not in self.contexts:
            self.error(f"control type {ptype} for context ({peer}, {core}) that never received")
            return
        ctx = self.contexts[(peer, core)]
        if ptype == codec.TYPE_SACK:
            index = ctx.find_state(seq, bitmap)
            if index is None:
                self.error(f"SACK ({peer}, {core}) E {seq} bitmap {bitmap:#x} matches no state since "
                           f"the last SACK, now E {ctx.expected} bitmap {ctx.bitmap():#x}")
                return
            ctx.sack_index = index
            ctx.sack_due = [due for due in ctx.sack_due if due[0] > index]
            ctx.unacked = [due for due in ctx.unacked if due[0] > index]
        elif ptype == codec.TYPE_NAK:
            last = ctx.nak_seen.get(seq)
            holdoff = self.settings["nak_holdoff"]
            if last is not None and cycle - last < holdoff - 32:
                self.error(f"NAK ({peer}, {core}) for {seq} bitmap {bitmap:#x} again after {cycle - last} "
                           f"cycles, holdoff {holdoff}, state E {ctx.expected} bitmap {ctx.bitmap():#x}, "
                           f"received {ctx.trace[-6:]}")
            ctx.nak_seen[seq] = cycle
            states = [state for state in ctx.history[-64:] if state[0] == seq]
            if not states:
                self.error(f"NAK ({peer}, {core}) first missing {seq} was never the expected sequence")
            elif all(bitmap & state[1] for state in states):
                self.error(f"NAK ({peer}, {core}) missing bitmap {bitmap:#x} marks received packets")
            if ctx.nak_due is not None and ctx.nak_due[0] == seq:
                ctx.nak_due = None
        else:
            self.error(f"unexpected control request type {ptype}")

    def check_requests(self, mark):
        self.mark = mark
        """Requests the block owes, measured in cycles with the transmit side ready."""

        def ready_cycles(since):
            return mark - since

        age_bound = 2 * self.settings["ack_age"] + REQUEST_BOUND
        for ctx in self.contexts.values():
            for index, when, why in ctx.sack_due:
                if ready_cycles(when) > REQUEST_BOUND:
                    self.error(f"no SACK for ({ctx.peer}, {ctx.core}) {why} at cycle {when}")
                    ctx.sack_due = []
                    break
            if ctx.unacked:
                count = self.settings["ack_count"] or 16
                if len(ctx.unacked) >= count and ready_cycles(ctx.unacked[count - 1][1]) > REQUEST_BOUND:
                    self.error(f"no SACK for ({ctx.peer}, {ctx.core}) after {count} accepted packets")
                    ctx.unacked = []
                elif ready_cycles(ctx.unacked[0][1]) > age_bound:
                    self.error(f"no SACK for ({ctx.peer}, {ctx.core}) {age_bound} cycles after "
                               f"an accepted packet at cycle {ctx.unacked[0][1]}")
                    ctx.unacked = []
            if ctx.nak_due is not None:
                gap, when = ctx.nak_due
                if ctx.expected != gap:
                    ctx.nak_due = None
                elif ready_cycles(when) > REQUEST_BOUND:
                    self.error(f"no NAK for ({ctx.peer}, {ctx.core}) gap at {gap} seen at cycle {when}")
                    ctx.nak_due = None
        for peer, when in list(self.rnr_due.items()):
            if ready_cycles(when) > REQUEST_BOUND:
                self.error(f"no RNR for peer {peer} after a refusal at cycle {when}")
                del self.rnr_due[peer]

    # delivery

    def start(self, tick):
        self.first_tick = tick
        self.next_delivery = (tick + 1) % TICK_MOD

    def deliver(self, tick, beats):
        """beats holds (tkeep, tdata, tuser) for every beat of one tick."""
        if self.next_delivery is None:
            self.error(f"tick {tick} delivered before the first tick pulse")
            return
        if tick != self.next_delivery:
            self.error(f"tick {tick} delivered, expected tick {self.next_delivery}")
        self.next_delivery = (tick + 1) % TICK_MOD
        self.delivered_ticks += 1
        events = []
        for number, (keep, data, user) in enumerate(beats):
            if user != tick:
                self.error(f"tick {tick} beat {number} TUSER {user:#x}, expected {tick:#x}")
            if keep == 0xFFFF:
                events += [data & (2**64 - 1), data >> 64]
            elif keep == 0x00FF:
                events.append(data & (2**64 - 1))
            elif keep == 0:
                if len(beats) != 1:
                    self.error(f"tick {tick} has an empty beat among {len(beats)}")
            else:
                self.error(f"tick {tick} beat {number} TKEEP {keep:#06x}")
        for ev in events:
            if codec.event_tick(ev) != tick:
                self.error(f"event {ev:#018x} of tick {codec.event_tick(ev)} delivered in tick {tick}")
            if self.delivered[ev]:
                self.error(f"event {ev:#018x} delivered twice")
            self.delivered[ev] += 1
            if self.stored[ev] <= 0:
                self.error(f"event {ev:#018x} delivered in tick {tick} but never accepted")
            else:
                self.stored[ev] -= 1
                if not self.stored[ev]:
                    del self.stored[ev]
        for ev in [ev for ev in self.stored if codec.event_tick(ev) == tick]:
            self.error(f"event {ev:#018x} of tick {tick} missing from its delivery")
            del self.stored[ev]
        if len(beats) == 1 and beats[0][0] == 0 and events:
            self.error(f"tick {tick} empty beat with events")
        if not events and not (len(beats) == 1 and beats[0][0] == 0):
            self.error(f"tick {tick} without events is not one empty beat")

    def offer_accept(self, peer, core):
        """Contexts kept for the piggybacked acknowledgment, two per peer in the order they became
        pending. No header carries one here, so the first stays first."""
        kept = self.offered.setdefault(peer, [])
        if core not in kept and len(kept) < 2:
            kept.append(core)

    def forget(self):
        """A reset loses everything the block held."""
        self.contexts.clear()
        self.pending_data.clear()
        self.pending_parser.clear()
        self.pending_causes.clear()
        self.expected_acks.clear()
        self.expected_pb.clear()
        self.last_pb_given.clear()
        self.offered.clear()
        self.newest.clear()
        self.waiting.clear()
        self.requirement.clear()
        self.tc_given.clear()
        self.tc_due.clear()
        self.tc_acked_expected.clear()
        self.stored.clear()
        self.rnr_due.clear()
        self.rnr_mark.clear()
        self.next_delivery = None
        self.first_tick = None
