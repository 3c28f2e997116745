from collections import deque
from dataclasses import dataclass, field
from itertools import islice

from .codec import (
    SEQ_MOD,
    TYPE_DATA,
    TYPE_NAK,
    TYPE_RS_ACK,
    TYPE_RS_CONF,
    TYPE_RS_REQ,
    TYPE_SACK,
    TYPE_SKIP,
    TYPE_TCLOSE,
    event_fields,
    event_tick,
    seq_sub,
    tick_after,
    tick_at_or_after,
    tick_sub,
)
from .refmodel import SendStream


CLOSE_APPLY_CYCLES = 64
# A restart clears the tick-close state 6 to 7 cycles after the start of its RESYNC write or the
# arrival of the request at the port, where the scoreboard cuts, and a release shows its first
# beat 5 cycles after it is decided. Tick-closes cut by a restart therefore still count for a
# first beat up to this many cycles after the cut. A bin is judged while the bin before it still
# drains, so a first beat that follows the previous bin's last one within this many cycles may
# have been decided as early as the previous bin's first beat.
RESTART_SLACK = 16
# A tick-close may be built a while before it leaves, so a core it leaves out may match any
# acknowledged state of this many cycles before its departure.
ACKED_LAG = 256
RESYNC_TYPES = (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF)


class CheckError(AssertionError):
    pass


def event_source(event):
    """Endpoint that accepted an event, from the chip and core fields its sender wrote."""
    fields = event_fields(event)
    return fields["chip"] << 2 | fields["core"] >> 5


def unwrap(seq, near):
    """Absolute sequence index of a 16-bit sequence, taken nearest to index near."""
    diff = seq_sub(seq, near % SEQ_MOD)
    if diff >= SEQ_MOD // 2:
        diff -= SEQ_MOD
    return near + diff


@dataclass
class StreamRecord:
    """What the wire showed of one (source, core, destination) stream."""

    queue: deque = field(default_factory=deque)  # (event, emit tick) accepted, not yet packed
    sent: dict = field(default_factory=dict)  # absolute index -> events
    emit: dict = field(default_factory=dict)  # absolute index -> emit tick
    arrived: dict = field(default_factory=dict)  # absolute index -> first arrival time
    arrivals: dict = field(default_factory=dict)  # absolute index -> every arrival time
    acked_at: dict = field(default_factory=dict)  # absolute index -> first covering ack at sender
    next_new: int = 0
    acks: SendStream = field(default_factory=SendStream)
    ack_checked: int = 0
    release_checked: int = 0
    retransmissions: int = 0
    droppable: int = 0  # leading queue entries that a restart may have freed unsent


@dataclass
class CloseRecord:
    """Tick-closes from one peer as they arrived at one receiver."""

    history: list = field(default_factory=list)  # (time, tick, next_seqs)
    sent_ticks: set = field(default_factory=set)
    seen: set = field(default_factory=set)  # ticks of every tick-close that arrived, applied or not


@dataclass
class CloseClaim:
    """One tick-close as it left, judged core by core once the stream shows its next sequence
    as of the end of the tick."""

    src: int
    dst: int
    run: int
    tick: int
    time: int
    epoch: int
    listed: dict
    omit_ok: dict  # core -> next sequences that the acknowledged tick-closes left the receiver


@dataclass
class FreshRun:
    """What the run after a restart of a pair has shown one sender, from the restart on."""

    old_epoch: int
    time: int
    arrived: dict = field(default_factory=dict)  # (core, epoch) -> sequences received from the peer
    sent: dict = field(default_factory=dict)  # (core, epoch) -> new packets sent to the peer
    closes: dict = field(default_factory=dict)  # epoch -> ticks of tick-closes received from the peer


class Scoreboard:
    """End-to-end checks over every instance of a system, fed by the drivers, the router and the sinks."""

    def __init__(self, models, log=None):
        self.models = models  # endpoint -> InstanceModel
        self.log = log
        self.errors = []
        self.expected = {ep: {} for ep in models}  # event -> delivered count
        self.streams = {}
        self.closes = {}
        self.tick_times = {ep: [] for ep in models}  # (time, tick number) of pulses
        self.delivered_ticks = {ep: [] for ep in models}
        self.delivered = {ep: 0 for ep in models}
        self.pending = {ep: 0 for ep in models}
        self.packets = {"data": 0, "control": 0, "retransmissions": 0, "events on wire": 0}
        self.wire = {}
        self.delivered_at = {ep: {} for ep in models}
        # set by failure tests: endpoints whose ticks may carry the error flag, peers whose
        # tick-closes a release need not wait for, and events that may be lost but not repeated
        self.error_ok = set()
        self.no_close_check = set()  # (peer, receiver)
        self.optional = {ep: {} for ep in models}
        self.error_ticks = {ep: [] for ep in models}
        self.pair_epochs = {}  # None while a pair's epoch is not known
        self.adopt = set()  # (src, dst) whose streams start at the first sequence seen
        self.earlier_closes = {}  # (src, dst) -> ticks of tick-closes that arrived before this run
        # resync: pairs down since a reset, and the send streams that restart with them
        self.down = set()  # frozenset pairs; copies accepted for them may be lost
        self.restart_due = set()  # (src, dst): streams start at 0 after src's next resync message
        self.loss_due = set()  # (src, dst): unacknowledged packets freed, RESYNC_LOSS owed
        self.restarted = set()  # (src, dst): src restarted its streams to dst at least once
        self.awaiting_up = set()  # (src, dst): src restarted or reset, not yet up with dst
        self.loss_allowed = set()  # (src, dst): copies not yet sent at src's restart, may be freed
        self.freed = {}  # (src, dst) -> events unacknowledged or unsent at a restart
        self.resync_losses = {}  # (src, dst) -> freed events that src's RESYNC_LOSS record excuses
        self.old_epochs = {}  # frozenset pair -> pair epoch before the pair went down
        self.first_release_free = set()  # endpoints reset, their first tick may be any
        self.flagged_losses = set()  # endpoints whose ticks delivered with the error flag may miss events
        self.kept_own = set()  # endpoints whose copies to themselves no error flag excuses
        # peer failure by TICK_TIMEOUT: a flagged release of these endpoints needs a peer that may
        # have failed, and is not checked against tick-closes
        self.timeout_flags = set()
        self.tick_timeout = {}  # endpoint -> TICK_TIMEOUT
        self.reset_ids = {}  # endpoint -> RESET_ID
        # (peer, receiver) -> pair epoch of the tick-closes the receiver applies, None from the
        # receiver's restart until its answer gives the epoch
        self.close_epoch = {}
        # (peer, receiver) while the receiver's pair with the peer is down: its tick-closes are
        # acknowledged and not kept
        self.close_down = set()
        self.frames = {ep: None for ep in models}  # endpoint -> (first, last beat) of the last tick
        self.close_cut_due = set()  # (peer, receiver): tick-closes cut at the receiver's restart
        self.sink_copies = {}  # (source, endpoint without an instance, core) -> copies accepted
        self.sink_accepted = {}  # (source, endpoint without an instance) -> [(cycle, core)]
        self.now = 0  # cycle of the last clock edge, kept by the testbench
        # (peer, receiver) -> (cycle, record) of tick-closes cut by a restart, which still count
        # for a release whose first beat came before that cycle
        self.cut_history = {}
        # rule checks that a test turns on: the cores and sequences of every tick-close (Ticks),
        # and no state of the run before a restart in a packet of the new pair epoch
        self.close_rules = False
        self.restart_rules = False
        self.close_runs = {}  # (src, dst) -> run of the streams, counted up at each restart
        self.close_claims = {}  # (src, dst, core) -> claims not yet judged for that core
        self.sent_closes = {}  # (src, dst) -> claims of every tick-close sent
        self.acked_states = {}  # (src, dst, run) -> [(time, core -> values)]
        self.newest_acked = {}  # (src, dst, run) -> tick
        self.fresh = {}  # (src, dst) -> FreshRun since the last restart
        self.rule_failures = []  # (cycle, message) of the two rule checks
        self.rules_deferred = False  # a test that counts the rule failures reads them at its end
        self.close_cores_judged = 0
        # the packets that the restart check failed, by id, kept so that no id is used again
        self.stale_packets = {}

    def fail(self, message):
        self.errors.append(message)
        if self.log:
            self.log.error(message)

    def check(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} check failures, first: {self.errors[0]}")

    def stream(self, src, core, dst):
        return self.streams.setdefault((src, core, dst), StreamRecord())

    def close_record(self, src, dst):
        return self.closes.setdefault((src, dst), CloseRecord())

    # stimulus side
    def tick_pulse(self, ep, time, number):
        self.tick_times[ep].append((time, number))

    def accepted(self, ep, result):
        if result.drop or result.empty_map:
            return
        for dst, event in result.copies:
            if dst not in self.expected:
                # an endpoint without an instance: the wire shows what left for it
                key = (ep, dst, result.port)
                self.sink_copies[key] = self.sink_copies.get(key, 0) + 1
                self.sink_accepted.setdefault((ep, dst), []).append((self.now, result.port))
                self.stream(ep, result.port, dst).queue.append((event, result.emit_tick))
                continue
            if event in self.expected[dst] or event in self.optional[dst]:
                self.fail(f"stimulus reused event {event:#018x}")
            self.expected[dst][event] = 0
            self.pending[dst] += 1
            self.stream(ep, result.port, dst).queue.append((event, result.emit_tick))

    # wire side
    def packet_sent(self, src, pkt, time):
        model = self.models.get(src)
        if pkt.errors:
            self.fail(f"{src}: bad packet on the wire {pkt}: {', '.join(pkt.errors)}")
            return
        h = pkt.header
        if model is not None and h["src"] != model.local_ep:
            self.fail(f"{src}: packet with src {h['src']}")
        # the epoch of RS_REQ, RS_ACK and RS_CONF belongs to the handshake; the last answer or
        # confirmation between two endpoints sets their pair epoch
        pair = frozenset((src, h["dst"]))
        if pkt.ptype in (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF):
            self._resync_sent(src, h["dst"], pkt)
        if pkt.ptype in (TYPE_RS_ACK, TYPE_RS_CONF):
            self.pair_epochs[pair] = h["epoch"]
        elif pkt.ptype != TYPE_RS_REQ and model is not None and pair not in self.down:
            epoch = self.pair_epochs.get(pair, model.epoch)
            fresh = self.fresh.get((src, h["dst"])) if self.restart_rules else None
            if epoch is not None and h["epoch"] != epoch and fresh and h["epoch"] == fresh.old_epoch:
                self.stale_packets[id(pkt)] = pkt
                self._rule_fail(f"{src}: {pkt} with the old epoch at cycle {self.now}, "
                                f"{self.now - fresh.time} cycles after the restart, pair epoch {epoch}")
            elif epoch is not None and h["epoch"] != epoch:
                self.fail(f"{src}: {pkt} with epoch {h['epoch']}, pair epoch {epoch}")
        if model is not None and h["dst"] in self.models:
            if self.restart_rules:
                self._fresh_sent(src, pkt)
            if self.close_rules and pkt.ptype == TYPE_TCLOSE:
                self._claim_close(src, pkt, time)
        if pkt.ptype == TYPE_DATA:
            self.packets["data"] += 1
            if model is not None:
                self._data_while_down(src, pkt)
            self._data_sent(src, pkt)
        else:
            self.packets["control"] += 1
            if pkt.ptype == TYPE_TCLOSE:
                self.close_record(src, h["dst"]).sent_ticks.add(pkt.body["tick"])
            if h.get("tc_ack_valid"):
                self._tc_ack_sent(src, h["dst"], h["tc_ack_tick"])

    def _data_while_down(self, src, pkt):
        """No data leaves on a pair from its restart until it is up again, and the new run uses
        the epoch of its handshake."""
        h = pkt.header
        dst = h["dst"]
        pair = frozenset((src, dst))
        if pair not in self.down:
            return
        if (src, dst) in self.restart_due:
            old = self.old_epochs.get(pair)
            if old is not None and h["epoch"] != old:
                self.fail(f"{src}: {pkt} with epoch {h['epoch']} at cycle {self.now}, before its "
                          f"first resync message to {dst}, old pair epoch {old}")
        elif (src, dst) in self.awaiting_up:
            self.fail(f"{src}: {pkt} at cycle {self.now}, while its pair with {dst} is down after "
                      f"a restart")
        elif self.pair_epochs.get(pair) is not None and h["epoch"] != self.pair_epochs[pair]:
            self.fail(f"{src}: {pkt} with epoch {h['epoch']}, handshake epoch "
                      f"{self.pair_epochs[pair]}")

    def _data_sent(self, src, pkt):
        h = pkt.header
        st = self.stream(src, h["core"], h["dst"])
        if (src, h["dst"]) in self.adopt and not st.sent:
            # a stream restarted before this scoreboard saw its first packets
            st.next_new = h["seq"]
            st.acks.oldest = st.acks.next_seq = h["seq"]
            st.ack_checked = st.release_checked = h["seq"]
        index = unwrap(h["seq"], st.next_new)
        events = tuple(pkt.events)
        if index < st.next_new:
            self.packets["retransmissions"] += 1
            st.retransmissions += 1
            if st.sent.get(index) != events or st.emit.get(index) != h["emit_tick"]:
                self.fail(f"{src}: retransmission of {pkt} differs from the first one")
            return
        if index != st.next_new:
            self.fail(f"{src}: {pkt} skips sequences, next new one is {st.next_new % SEQ_MOD}")
            return
        if seq_sub(h["seq"], st.acks.oldest) >= 32:
            self.fail(f"{src}: {pkt} outside the window, oldest unacknowledged {st.acks.oldest}")
        st.acks.close()
        st.next_new += 1
        st.sent[index] = events
        st.emit[index] = h["emit_tick"]
        if self.close_rules:
            self._judge_closes(src, h["core"], h["dst"], index, h["emit_tick"])
        self.packets["events on wire"] += len(events)
        for event in events:
            self.wire[(h["dst"], event)] = (src, h["core"], index)
        optional = self.optional.get(h["dst"], {})
        for event in events:
            # copies freed unsent at a restart are a prefix of the carried queue
            head = [want for want, _ in islice(st.queue, st.droppable + 1)] if st.droppable else []
            if event in head:
                for _ in range(head.index(event)):
                    st.queue.popleft()
                st.droppable = 0
            if st.queue and st.queue[0][0] == event:
                st.droppable = 0
            elif event in optional:
                continue
            if not st.queue:
                self.fail(f"{src}: {pkt} carries event {event:#018x} that was never accepted")
                return
            want, emit = st.queue.popleft()
            if want != event:
                self.fail(f"{src}: {pkt} carries {event:#018x}, stream order wants {want:#018x}")
                return
            if emit != h["emit_tick"]:
                self.fail(f"{src}: event {event:#018x} of emit tick {emit} in {pkt}")

    def _tc_ack_sent(self, src, dst, tick):
        rec = self.closes.get((dst, src))
        seen = rec.seen if rec else ()
        if tick not in seen and tick not in self.earlier_closes.get((dst, src), ()):
            self.fail(f"{src}: acknowledges tick-close {tick} of {dst} that never arrived")

    def packet_arrived(self, dst, pkt, time):
        if pkt.errors:
            return
        h = pkt.header
        src = h["src"]
        if dst in self.models and src in self.models:
            if self.restart_rules:
                self._fresh_arrived(dst, src, pkt)
            if self.close_rules and h.get("tc_ack_valid") and pkt.ptype not in RESYNC_TYPES:
                self._close_acked(dst, src, h["tc_ack_tick"], h["epoch"], time)
        # the answerer is up at the confirmation, the requester not before its answer
        if pkt.ptype == TYPE_RS_CONF or (pkt.ptype == TYPE_RS_ACK
                                         and pkt.body["reset_id"] == self.reset_ids.get(dst, 0)):
            self.awaiting_up.discard((dst, src))
            # an answer with the kept bit clear leaves the requester waiting to answer the peer's
            # own request, and so for the RS_CONF of that answer
            if pkt.ptype == TYPE_RS_CONF or pkt.body["kept"]:
                self.close_down.discard((src, dst))
        pair_epoch = self.pair_epochs.get(frozenset((src, dst)))
        if (pkt.ptype not in (TYPE_RS_REQ, TYPE_RS_ACK, TYPE_RS_CONF) and pair_epoch is not None
                and h["epoch"] != pair_epoch):
            # from a run before a reset or restart, dropped by the epoch check
            return
        if pkt.ptype == TYPE_DATA:
            st = self.stream(src, h["core"], dst)
            index = unwrap(h["seq"], st.next_new)
            st.arrived.setdefault(index, time)
            st.arrivals.setdefault(index, []).append(time)
            if h["ack_valid"]:
                self._ack_arrived(dst, src, h["ack_core"], h["ack_seq"], None, h["epoch"], time)
        elif pkt.ptype == TYPE_TCLOSE:
            rec = self.close_record(src, dst)
            rec.seen.add(pkt.body["tick"])
            entry = (time, pkt.body["tick"], dict(pkt.next_seqs))
            epoch = self.close_epoch.get((src, dst), h["epoch"])
            if (src, dst) not in self.close_down and h["epoch"] == epoch:
                rec.history.append(entry)
        elif pkt.ptype == TYPE_RS_ACK and pkt.body["reset_id"] == self.reset_ids.get(dst, 0):
            # the requester takes the answer's epoch
            self.close_epoch[(src, dst)] = pkt.body["new_epoch"]
        elif pkt.ptype == TYPE_RS_REQ and (src, dst) in self.close_cut_due:
            # the new request restarts the pair at the receiver
            self.close_cut_due.discard((src, dst))
            self._cut_closes(src, dst, time)
            self.close_epoch[(src, dst)] = None
            self.close_down.add((src, dst))
        elif pkt.ptype == TYPE_SACK:
            self._ack_arrived(dst, src, pkt.body["core"], pkt.body["seq"], pkt.body["bitmap"],
                              h["epoch"], time)
        elif pkt.ptype == TYPE_SKIP:
            # a stream-skip counts every sequence before its next sequence as received
            st = self.stream(src, pkt.body["core"], dst)
            upto = unwrap(pkt.body["seq"], st.next_new)
            for index in range(max(0, upto - 64), upto):
                st.arrived.setdefault(index, time)
                st.arrivals.setdefault(index, []).append(time)

    def _ack_arrived(self, sender, receiver, core, ack, bitmap, epoch=None, time=None):
        """An acknowledgment from receiver for the stream (core, receiver) of sender."""
        pair = frozenset((sender, receiver))
        if pair in self.down:
            # one of the old run still counts at a sender that has not restarted yet, because it
            # decides whether that restart frees an unacknowledged packet, and one of the new run
            # counts once the sender is up
            old = self.old_epochs.get(pair)
            old_run = (sender, receiver) in self.restart_due and old is not None and epoch == old
            new_run = ((sender, receiver) not in (self.restart_due | self.awaiting_up)
                       and epoch is not None and epoch == self.pair_epochs.get(pair))
            if not old_run and not new_run:
                return
        st = self.stream(sender, core, receiver)
        upto = unwrap(ack, st.next_new)
        for index in range(max(st.ack_checked, upto - 64), upto):
            if index not in st.arrived:
                self.fail(f"{receiver}: acknowledges sequence {index % SEQ_MOD} of stream "
                          f"({sender}, core {core}) that never arrived")
                break
        st.ack_checked = max(st.ack_checked, upto)
        if time is not None:
            for index in range(max(0, upto - 64), upto):
                st.acked_at.setdefault(index, time)
            for i in range(32 if bitmap is not None else 0):
                if bitmap >> i & 1:
                    st.acked_at.setdefault(upto + 1 + i, time)
        st.acks.cumulative(ack)
        if bitmap is not None:
            for i in range(32):
                if bitmap >> i & 1 and upto + 1 + i not in st.arrived:
                    self.fail(f"{receiver}: SACK marks sequence {(ack + 1 + i) % SEQ_MOD} of "
                              f"stream ({sender}, core {core}) that never arrived")
            st.acks.selective(ack, bitmap)

    # delivery side
    def tick_delivered(self, ep, tick, beats, time, error_flag=False, end=None):
        """One tick from the delivery port: beats are (tdata, tkeep, tuser, tlast), the first at
        cycle time and the last at cycle end."""
        model = self.models[ep]
        previous = self.frames[ep]
        self.frames[ep] = (time, time if end is None else end)
        judged = previous[0] if previous and time - previous[1] <= RESTART_SLACK else time
        done = self.delivered_ticks[ep]
        if done:
            want = (done[-1] + 1) % 65536
        elif ep in self.first_release_free:
            want = None
        else:
            want = model.release
        if want is not None and tick != want:
            self.fail(f"{ep}: tick {tick} delivered, tick {want} expected next")
        done.append(tick)
        self.first_release_free.discard(ep)
        self.delivered_at[ep][tick] = time
        if error_flag:
            self.error_ticks[ep].append(tick)
            if ep in self.timeout_flags:
                self._check_flag(ep, tick, time)
            elif ep not in self.error_ok:
                self.fail(f"{ep}: tick {tick} delivered with the error flag")

        if len(beats) > 1 and any(b[1] == 0 for b in beats):
            self.fail(f"{ep}: tick {tick} has an empty beat among {len(beats)} beats")
        for data, keep, user, last in beats:
            if keep not in (0xFFFF, 0x00FF, 0x0000):
                self.fail(f"{ep}: tick {tick} beat with TKEEP {keep:#06x}")
            if user & 0xFFFF != tick:
                self.fail(f"{ep}: TUSER {user:#x} inside tick {tick}")
            events = []
            if keep & 0x00FF:
                events.append(data & ((1 << 64) - 1))
            if keep & 0xFF00:
                events.append(data >> 64)
            for event in events:
                self._event_delivered(ep, tick, event)
        if not beats[-1][3]:
            self.fail(f"{ep}: tick {tick} does not end with TLAST")

        local = [t for when, t in self.tick_times[ep] if when <= time]
        if not local or tick_after(tick, local[-1]):
            self.fail(f"{ep}: tick {tick} delivered before the local tick reached it")
        if not (error_flag and ep in self.timeout_flags):
            self._check_release(ep, tick, time, judged)

    def _event_delivered(self, ep, tick, event):
        if event not in self.expected[ep] and event in self.optional[ep]:
            if self.optional[ep][event]:
                self.fail(f"{ep}: event {event:#018x} delivered again in tick {tick}")
            self.optional[ep][event] += 1
            return
        count = self.expected[ep].get(event)
        if count is None:
            self.fail(f"{ep}: delivered event {event:#018x} in tick {tick} was never sent to it")
            return
        if count:
            self.fail(f"{ep}: event {event:#018x} delivered again in tick {tick}")
        if event_tick(event) != tick:
            self.fail(f"{ep}: event {event:#018x} for tick {event_tick(event)} delivered in tick {tick}")
        self.expected[ep][event] = count + 1
        if not count:
            self.delivered[ep] += 1
            self.pending[ep] -= 1

    def _check_release(self, ep, tick, time, judged):
        """Tick must not be released before every peer has closed the tick before it. The
        tick-closes that count are those kept at cycle judged, the earliest decision."""
        model = self.models[ep]
        before = (tick - 1) % 65536
        for peer in range(64):
            if not model.peer_mask >> peer & 1 or (peer, ep) in self.no_close_check:
                continue
            rec = self._closes_at(peer, ep, judged)
            newest, required, own, later = None, {}, None, None
            for when, number, seqs in rec.history if rec else []:
                if when >= time:
                    break
                if newest is not None and not tick_after(number, newest):
                    continue
                newest = number
                required.update(seqs)
                if not tick_after(number, before):
                    own = dict(required)
                elif later is None:
                    later = dict(required)
            if newest is None or not tick_at_or_after(newest, before):
                self.fail(f"{ep}: tick {tick} released without a tick-close for {before} from {peer}")
                continue
            # a tick is judged by its own tick-close, or by the first newer one when its own was lost
            required = later if own is None or later is not None and self._lost_close(rec, before) else own
            for core, need in required.items():
                st = self.stream(peer, core, ep)
                upto = unwrap(need, st.next_new)
                for index in range(st.release_checked, upto):
                    arrived = st.arrived.get(index)
                    if arrived is not None and arrived < time:
                        continue
                    refused_later = any(
                        st.arrived.get(k, time) < time and k in st.emit
                        and tick_after(st.emit[k], before)
                        for k in range(max(0, index - 32), index + 1)
                    )
                    if not refused_later:
                        self.fail(f"{ep}: tick {tick} released before sequence {index % SEQ_MOD} "
                                  f"of ({peer}, core {core}) arrived")
                    break
                else:
                    st.release_checked = max(st.release_checked, upto)

    @staticmethod
    def _lost_close(rec, tick):
        return all(number != tick for _, number, _ in rec.history)

    def _check_flag(self, ep, tick, time):
        """A flag on bin t+1 needs a peer that may be failed when it is released: one without a
        tick-close for t-1 or later before the pulse of t+1 (it has not rejoined), or any peer
        once the bin can have waited TICK_TIMEOUT cycles since the pulse of t."""
        model = self.models[ep]
        pulses = {number: when for when, number in self.tick_times[ep] if when <= time}
        pulse_end, pulse_before = pulses.get(tick), pulses.get((tick - 1) % 65536)
        timeout = self.tick_timeout.get(ep, 65536)
        if pulse_end is None or pulse_before is None or timeout == 0 or time - pulse_before >= timeout:
            return
        # the tick tracker's latency from arrival to applied tick-close is not specified
        applied_by = pulse_end - CLOSE_APPLY_CYCLES
        closed = []
        for peer in range(64):
            if not model.peer_mask >> peer & 1:
                continue
            rec = self._closes_at(peer, ep, time)
            ticks = [number for when, number, _ in (rec.history if rec else []) if when < applied_by]
            if not any(tick_at_or_after(number, (tick - 2) % 65536) for number in ticks):
                return
            closed.append(peer)
        self.fail(f"{ep}: tick {tick} delivered with the error flag {time - pulse_before} cycles after "
                  f"the pulse of tick {(tick - 1) % 65536}, although peers {closed} had closed tick "
                  f"{(tick - 2) % 65536} before the pulse of tick {tick}")

    # resync
    def endpoint_reset(self, ep, model, time=None):
        """ep was reset: what it held is lost, and its pairs are down until pair_up."""
        self.models[ep] = model
        self.delivered_ticks[ep] = []
        self.first_release_free.add(ep)
        for other in list(self.models):
            self.pair_down(ep, other, cleared={ep}, time=time, reset=ep)
            self.close_epoch[(other, ep)] = 0
            self.close_down.add((other, ep))
        self.frames[ep] = None
        for other in list(self.models):
            self.restart_due.discard((ep, other))
            self.awaiting_up.add((ep, other))
            self._restart_streams(ep, other)

    def request_opened(self, ep, epoch):
        """CTRL.ENABLE after ep's reset loads EPOCH as the pair epoch of every pair not yet up."""
        for other in list(self.models):
            self.close_epoch[(other, ep)] = epoch

    def pair_restarted(self, x, y, time=None):
        """A RESYNC write restarted the pair on both sides: the pair epoch moves on by one."""
        epoch = self.pair_epochs.get(frozenset((x, y)))
        self.pair_down(x, y, cleared={x, y}, time=time)
        if epoch is not None:
            for key in {(x, y), (y, x)}:
                self.close_epoch[key] = (epoch + 1) % 16

    def pair_down(self, x, y, cleared=(), time=None, reset=None):
        """The pair of x and y goes down. After a reset of endpoint reset, the copies it held,
        to it or from it, may be lost but never repeated; after a restart only the copies that
        a sender frees at its restart and logs by RESYNC_LOSS may be lost (resync_loss_logged).

        The tick-close state of the endpoints in cleared is cleared now, that of the others when
        the peer's new request arrives and restarts the pair there.
        """
        self.down.add(frozenset((x, y)))
        for src, dst in {(x, y), (y, x)}:
            if reset is not None:
                self.excuse(dst, lambda e, src=src: event_source(e) == src)
                for (s, _, d), st in self.streams.items():
                    if (s, d) == (src, dst):
                        st.queue.clear()
            self.restart_due.add((src, dst))
            if dst in cleared:
                self._cut_closes(src, dst, time)
                self.close_cut_due.discard((src, dst))
                self.close_down.add((src, dst))
            else:
                # the old run's packets are excused, so only the ticks of its tick-closes still count
                rec = self.closes.get((src, dst))
                if rec:
                    rec.history = [(when, number, {}) for when, number, _ in rec.history]
                self.close_cut_due.add((src, dst))
        pair = frozenset((x, y))
        if self.pair_epochs.get(pair) is not None:
            self.old_epochs[pair] = self.pair_epochs[pair]
            for src, dst in {(x, y), (y, x)}:
                if src != reset:
                    self.fresh[(src, dst)] = FreshRun(self.pair_epochs[pair], self.now if time is None else time)
        self.pair_epochs[pair] = None

    def pair_up(self, x, y):
        """The handshake of x and y has ended on both sides: later copies are delivered once.
        Returns the pair epoch of the last RS_ACK or RS_CONF between them."""
        pair = frozenset((x, y))
        self.down.discard(pair)
        for src, dst in {(x, y), (y, x)}:
            self.awaiting_up.discard((src, dst))
            if (src, dst) in self.restart_due:
                self.fail(f"{src}: pair with {dst} up without a resync message from {src}")
                self.restart_due.discard((src, dst))
        return self.pair_epochs.get(pair)

    def _resync_sent(self, src, dst, pkt):
        if pkt.ptype == TYPE_RS_ACK:
            # the answerer takes the answer's epoch, and keeps tick-closes from the confirmation on
            self.close_epoch[(dst, src)] = pkt.body["new_epoch"]
        # a restart ends before the first resync message of the restarted side leaves
        if (src, dst) not in self.restart_due:
            return
        self.restart_due.discard((src, dst))
        self.restarted.add((src, dst))
        self.awaiting_up.add((src, dst))
        freed = self._unacknowledged(src, dst)
        if freed:
            self.loss_due.add((src, dst))
        # copies accepted and not yet sent may sit in closed packets, which the restart frees,
        # or in open ones, which the new run sends
        carried = {core: st.queue for (s, core, d), st in self.streams.items()
                   if (s, d) == (src, dst) and st.queue}
        unsent = {event for queue in carried.values() for event, _ in queue}
        if unsent:
            self.loss_allowed.add((src, dst))
        if freed or unsent:
            self.freed.setdefault((src, dst), set()).update(freed | unsent)
        self._restart_streams(src, dst)
        for core, queue in carried.items():
            st = self.stream(src, core, dst)
            st.queue = queue
            st.droppable = len(queue)

    def _unacknowledged(self, src, dst):
        """Events of the packets from src to dst that the wire shows sent and not acknowledged."""
        events = set()
        for (s, _, d), st in self.streams.items():
            if (s, d) != (src, dst) or not st.acks.outstanding():
                continue
            oldest = unwrap(st.acks.oldest, st.next_new)
            for index in range(oldest, st.next_new):
                if index % SEQ_MOD not in st.acks.acked:
                    events.update(st.sent.get(index, ()))
        return events

    def resync_loss_logged(self, src, dst):
        """src logged RESYNC_LOSS for dst: the events of the packets it freed may be lost."""
        freed = self.freed.pop((src, dst), set())
        self.excuse(dst, lambda e: e in freed)
        self.resync_losses.setdefault((src, dst), set()).update(freed)

    def silence_logged(self, src, dst):
        """src logged EP_SILENT for dst while the pair was down: its streams to dst failed and
        freed their slots before the restart, so the copies its restart found unacknowledged or
        unsent may be lost without a RESYNC_LOSS record."""
        freed = self.freed.pop((src, dst), set())
        self.excuse(dst, lambda e: e in freed)

    def resync_lost(self):
        """(src, dst) -> events unacknowledged or unsent at restarts and excused by RESYNC_LOSS,
        and how many of them were never delivered."""
        counts = {}
        for (src, dst), freed in self.resync_losses.items():
            delivered = sum(1 for e in freed if self.expected[dst].get(e) or self.optional[dst].get(e))
            counts[(src, dst)] = (len(freed), len(freed) - delivered)
        return counts

    def _restart_streams(self, src, dst):
        for key in [k for k in self.streams if (k[0], k[2]) == (src, dst)]:
            del self.streams[key]
        # tick-closes of the old run that wait for packets the restart freed are not judged
        run = self.close_runs.get((src, dst), 0) + 1
        self.close_runs[(src, dst)] = run
        for key in [k for k in self.close_claims if k[:2] == (src, dst)]:
            self.close_claims[key] = [c for c in self.close_claims[key] if c.run >= run]

    # tick-close contents (Ticks)
    def _rule_fail(self, message):
        self.rule_failures.append((self.now, message))
        if self.rules_deferred:
            if self.log:
                self.log.error(message)
        else:
            self.fail(message)

    def _claim_close(self, src, pkt, time):
        """Record a tick-close as it leaves. One with an epoch other than the old one, sent while
        its sender's restart is due, belongs to the run after that restart."""
        h = pkt.header
        dst, tick, epoch = h["dst"], pkt.body["tick"], h["epoch"]
        current = self.close_runs.get((src, dst), 0)
        fresh = self.fresh.get((src, dst))
        due = (src, dst) in self.restart_due
        if fresh is not None and epoch == fresh.old_epoch and not due:
            # of the run before the restart, which the restart check judges
            return
        later = due and fresh is not None and epoch != fresh.old_epoch
        run = current + 1 if later else current
        states = self.acked_states.get((src, dst, run), [])
        omit_ok = {}
        for core in range(32):
            values = {0} if not states or states[0][0] > time - ACKED_LAG else set()
            for when, state in states:
                if when <= time - ACKED_LAG:
                    values = set(state[core])
                elif when <= time:
                    values |= state[core]
            omit_ok[core] = values
        claim = CloseClaim(src, dst, run, tick, time, epoch, dict(pkt.next_seqs), omit_ok)
        self.sent_closes.setdefault((src, dst), []).append(claim)
        for core in range(self.models[src].sizes.cores):
            st = self.streams.get((src, core, dst)) if run == current else None
            if st is not None and st.next_new and tick_after(st.emit.get(st.next_new - 1, tick), tick):
                index = st.next_new - 1
                while index - 1 in st.emit and tick_after(st.emit[index - 1], tick):
                    index -= 1
                self._decide_close(claim, core, index)
            else:
                self.close_claims.setdefault((src, dst, core), []).append(claim)

    def _judge_closes(self, src, core, dst, index, emit):
        claims = self.close_claims.get((src, dst, core))
        if not claims:
            return
        run = self.close_runs.get((src, dst), 0)
        waiting = []
        for claim in claims:
            if claim.run == run and tick_after(emit, claim.tick):
                self._decide_close(claim, core, index)
            else:
                waiting.append(claim)
        self.close_claims[(src, dst, core)] = waiting

    def _decide_close(self, claim, core, index):
        """index is the stream's next sequence as of the end of the claim's tick."""
        seq = index % SEQ_MOD
        self.close_cores_judged += 1
        where = (f"{claim.src}: tick-close for {claim.tick} to {claim.dst} with epoch {claim.epoch} "
                 f"at cycle {claim.time}")
        if core in claim.listed:
            if claim.listed[core] != seq:
                self._rule_fail(f"{where} lists core {core} with {claim.listed[core]}, its next "
                                f"sequence as of the end of the tick is {seq}")
        elif seq not in claim.omit_ok[core]:
            self._rule_fail(f"{where} leaves out core {core}, whose next sequence as of the end of "
                            f"the tick is {seq}, while the acknowledged tick-closes gave "
                            f"{sorted(claim.omit_ok[core])}")

    def _close_acked(self, src, dst, tick, epoch, time):
        """A tc_ack from dst reached src: the acknowledged state moves to that tick-close."""
        copies = [c for c in self.sent_closes.get((src, dst), [])
                  if c.tick == tick and c.epoch == epoch and c.time <= time]
        if not copies:
            return
        run = max(c.run for c in copies)
        copies = [c for c in copies if c.run == run]
        key = (src, dst, run)
        newest = self.newest_acked.get(key)
        if newest is not None and not tick_after(tick, newest):
            return
        self.newest_acked[key] = tick
        states = self.acked_states.setdefault(key, [])
        before = states[-1][1] if states else {core: {0} for core in range(32)}
        state = {}
        for core in range(32):
            values = {c.listed[core] for c in copies if core in c.listed}
            if not values:
                state[core] = before[core]
            elif all(core in c.listed for c in copies):
                state[core] = values
            else:
                state[core] = before[core] | values
        states.append((time, state))

    def _judge_final(self):
        """Every stream has sent what it accepted, so its next sequence is final."""
        for (src, dst, core), claims in self.close_claims.items():
            st = self.streams.get((src, core, dst))
            if st is not None and st.queue:
                continue
            run = self.close_runs.get((src, dst), 0)
            for claim in claims:
                if claim.run == run:
                    self._decide_close(claim, core, st.next_new if st else 0)
        self.close_claims = {}

    # state of the run before a restart (Resync and stream failure)
    def _fresh_sent(self, src, pkt):
        h = pkt.header
        dst, epoch = h["dst"], h["epoch"]
        fresh = self.fresh.get((src, dst))
        if fresh is None or epoch == fresh.old_epoch or pkt.ptype in RESYNC_TYPES:
            return
        after = f"at cycle {self.now}, {self.now - fresh.time} cycles after the restart"
        if pkt.ptype == TYPE_DATA:
            key = (h["core"], epoch)
            fresh.sent[key] = max(fresh.sent.get(key, 0), h["seq"] + 1)
            if h["ack_valid"]:
                self._fresh_ack(src, dst, pkt, h["ack_core"], h["ack_seq"], fresh, after)
        elif pkt.ptype in (TYPE_SACK, TYPE_NAK):
            self._fresh_ack(src, dst, pkt, pkt.body["core"], pkt.body["seq"], fresh, after)
        elif pkt.ptype == TYPE_SKIP:
            core, seq = pkt.body["core"], pkt.body["seq"]
            sent = fresh.sent.get((core, epoch), 0)
            if seq > sent:
                self.stale_packets[id(pkt)] = pkt
                self._rule_fail(f"{src}: {pkt} with the new epoch {after}, old epoch "
                                f"{fresh.old_epoch}: the new run of core {core} has sent {sent} "
                                f"packets to {dst}")
        if pkt.ptype != TYPE_DATA and h.get("tc_ack_valid"):
            seen = fresh.closes.get(epoch, set())
            if h["tc_ack_tick"] not in seen:
                self.stale_packets[id(pkt)] = pkt
                self._rule_fail(f"{src}: {pkt} with the new epoch {after} acknowledges tick-close "
                                f"{h['tc_ack_tick']}, old epoch {fresh.old_epoch}, tick-closes of "
                                f"{dst} received in the new run {sorted(seen)}")

    def _fresh_ack(self, src, dst, pkt, core, seq, fresh, after):
        got = fresh.arrived.get((core, pkt.header["epoch"]), set())
        if seq and (seq > len(got) or any(k not in got for k in range(seq))):
            self.stale_packets[id(pkt)] = pkt
            self._rule_fail(f"{src}: {pkt} with the new epoch {after} acknowledges sequences "
                            f"below {seq} of ({dst}, core {core}), old epoch {fresh.old_epoch}, "
                            f"new run received {sorted(got)[:8]}")

    def _fresh_arrived(self, dst, src, pkt):
        fresh = self.fresh.get((dst, src))
        if fresh is None:
            return
        epoch = pkt.header["epoch"]
        if epoch == fresh.old_epoch:
            return
        if pkt.ptype == TYPE_DATA:
            fresh.arrived.setdefault((pkt.header["core"], epoch), set()).add(pkt.header["seq"])
        elif pkt.ptype == TYPE_TCLOSE:
            fresh.closes.setdefault(epoch, set()).add(pkt.body["tick"])

    def _cut_closes(self, src, dst, time=None):
        """Tick-closes of an earlier run no longer count for releases, but may still be acknowledged.

        A tick is checked when its last beat has been taken, so a release that began before the
        restart is still judged by the tick-closes cut here. The streams of the old run are
        excused, so only their ticks are kept."""
        record = self.closes.pop((src, dst), None)
        if record:
            self.earlier_closes.setdefault((src, dst), set()).update(record.seen)
            if time is not None:
                kept = CloseRecord(history=[(when, number, {}) for when, number, _ in record.history])
                self.cut_history.setdefault((src, dst), []).append((time, kept))

    def _closes_at(self, peer, ep, time):
        """The tick-closes of peer that counted at ep for a release whose first beat came at time.

        No tick-close of the new run arrives within the slack, because the pair must come up
        first."""
        for cut, record in self.cut_history.get((peer, ep), []):
            if time < cut + RESTART_SLACK:
                return record
        return self.closes.get((peer, ep))

    def excuse(self, ep, predicate):
        """Events that a failure may lose: taken out of the expected set, still delivered once at most."""
        table = self.expected[ep]
        for event in [e for e, n in table.items() if n == 0 and predicate(e)]:
            del table[event]
            self.optional[ep][event] = 0
            self.pending[ep] -= 1

    def finish(self, drained=True):
        """Final checks once traffic has stopped and the last ticks have been delivered."""
        if self.close_rules and drained:
            self._judge_final()
        for ep, table in self.expected.items():
            done = self.delivered_ticks[ep]
            last = done[-1] if done else None
            lost = [e for e, n in table.items() if n == 0
                    and last is not None and not tick_after(event_tick(e), last)]
            flagged = set(self.error_ticks[ep]) if ep in self.flagged_losses else set()
            missing = [e for e in lost if event_tick(e) not in flagged
                       or ep in self.kept_own and event_source(e) == ep
                       or self._closed_before(event_source(e), ep, event_tick(e))]
            if len(missing) < len(lost) and self.log:
                sources = sorted({event_source(e) for e in lost if e not in set(missing)})
                self.log.info(f"{ep}: {len(lost) - len(missing)} events of {sources} lost in ticks "
                              f"delivered with the error flag")
            if missing:
                self.fail(f"{ep}: {len(missing)} events never delivered in their tick, "
                          f"first {missing[0]:#018x} for tick {event_tick(missing[0])}, "
                          f"{self.trace(ep, missing[0])}")
            if drained and self.pending[ep] - len(lost):
                self.fail(f"{ep}: {self.pending[ep] - len(lost)} events still wait for later ticks")
        # a reset loses the copies that were accepted but not yet sent
        for (src, core, dst), st in self.streams.items() if drained else ():
            # copies for an endpoint without an instance may be dropped on a failed stream,
            # which the statistics check counts
            if st.queue and dst in self.expected:
                self.fail(f"{src}: {len(st.queue)} accepted copies for ({core}, {dst}) never sent")

    def _closed_before(self, peer, ep, tick):
        """Whether peer had closed the tick before tick at ep well before tick was released.

        A bin released with the error flag may lack only the events of a peer that had not
        closed the tick before it, a failed one, because the release waited for every other
        peer. A tick-close counts when it arrived CLOSE_APPLY_CYCLES before the first beat, and
        so does every packet it requires."""
        released = self.delivered_at[ep].get(tick)
        if released is None:
            return False
        before = (tick - 1) % 65536
        by = released - CLOSE_APPLY_CYCLES
        rec = self._closes_at(peer, ep, released)
        newest, required = None, {}
        for when, number, seqs in rec.history if rec else []:
            if when >= by:
                break
            if newest is not None and not tick_after(number, newest):
                continue
            newest = number
            required.update(seqs)
        if newest is None or not tick_at_or_after(newest, before):
            return False
        for core, need in required.items():
            st = self.streams.get((peer, core, ep))
            if st is None:
                return False
            upto = unwrap(need, st.next_new)
            for index in range(max(0, upto - 64), upto):
                accepted = self._accepted_at(st, index)
                if accepted is None or accepted >= by:
                    return False
        return True

    @staticmethod
    def _accepted_at(st, index):
        """Latest time by which a packet can have been accepted: its last arrival before the first
        acknowledgment that covered it, because an arrival refused for room is not an acceptance
        and the ports do not show which copy the receiver took."""
        times = st.arrivals.get(index)
        if not times:
            return None
        acked = st.acked_at.get(index)
        before = [t for t in times if acked is None or t < acked]
        return before[-1] if before else times[0]

    def trace(self, ep, event):
        """Where an event was last seen, for failure messages."""
        seen = self.wire.get((ep, event))
        tick = event_tick(event)
        released = self.delivered_at[ep].get(tick)
        if seen is None:
            return f"never on the wire, tick released at cycle {released}"
        src, core, index = seen
        st = self.stream(src, core, ep)
        rec = self.closes.get((src, ep))
        closes = [(when, number, seqs.get(core)) for when, number, seqs in (rec.history if rec else [])
                  if released is None or when < released][-3:]
        return (f"sent by {src} core {core} in sequence {index % SEQ_MOD} with emit tick "
                f"{st.emit.get(index)}, arrived at cycle {st.arrived.get(index)}, "
                f"tick released at cycle {released}, {st.retransmissions} retransmissions "
                f"on the stream, last tick-closes (arrival, tick, next sequence of the core) {closes}")

    def summary(self):
        return {
            "expected": sum(len(t) for t in self.expected.values()),
            "delivered": sum(self.delivered.values()),
            **self.packets,
        }
