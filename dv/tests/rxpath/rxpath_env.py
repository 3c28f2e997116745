import itertools
import logging
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamSink

from dv.model import codec
from dv.rxmodel.scoreboard import PARSER_CAUSES, Receiver, tick_newer
from dv.rxmodel.sender import Peer

PERIOD_PS = 2778
TICK_MOD = codec.TICK_MOD
PB_ACK_W = 22
TICK_OPT_W = 17

DEFAULTS = dict(ack_count=8, ack_age=128, nak_holdoff=600, tc_resend=1024,
                tick_timeout=0xFFFFFF, rnr_threshold=160, rnr_pause=512, rob_reserve=124,
                base_timeout=1024)


class DeliveryBus(AxiStreamBus):
    _signals = {"tdata": "tdata_o"}
    _optional_signals = {"tvalid": "tvalid_o", "tready": "tready_i", "tlast": "tlast_o",
                         "tkeep": "tkeep_o", "tuser": "tuser_o"}


class Item:
    """A packet waiting for the link, with what its delivery tells the model."""

    def __init__(self, packet, kind, sent=None, cause=None):
        self.packet = packet
        self.kind = kind
        self.sent = sent
        self.cause = cause


def pause_random(rng, probability):
    while True:
        yield rng.random() < probability


def pause_long(rng):
    while True:
        if rng.random() < 0.003:
            for _ in range(rng.randint(100, 600)):
                yield True
        yield rng.random() < 0.3


def pause_alternate():
    while True:
        yield True
        yield False


class RxPathEnv:
    """Router, peers, transmit side and delivery sink around the receive path."""

    def __init__(self, dut, seed, peers, subs=(), local_ep=5, epoch=3, start_seq=0, **settings):
        self.dut = dut
        self.log = logging.getLogger("cocotb.rxpath")
        self.rng = random.Random(seed)
        self.local_ep = local_ep
        self.epoch = epoch
        self.settings = dict(DEFAULTS)
        self.settings.update(settings)
        self.num_endpoints = len(dut.sub_mask_i)
        self.num_cores = len(dut.core_enable_i)
        self.settings["ep_bits"] = len(dut.ctrl_peer_o)
        self.settings["num_cores"] = self.num_cores
        self.peer_cores = dict(peers)
        self.sub_eps = set(subs) | set(peers)
        self.start_seq = start_seq
        self.serials = itertools.count(1)
        self.interleave = 0.3
        self.ack_ready_p = 0.9
        self.ctrl_ready_p = 0.9
        self.drop_p = 0.0
        self.dup_p = 0.0
        self.reorder_depth = 0
        self.tc_drop_p = 0.0
        self.retx_after = 600
        self.check_release = True
        self.errors = []
        # peer failure cases record instead of failing
        self.allow_failure = False
        self.ignore_peers = set()
        self.peer_fails = []
        self.rx_records = []
        self.flagged_ticks = set()
        self.failed_accepts = 0
        self.sink = AxiStreamSink(DeliveryBus(dut, "m_axis"), dut.clk_i, dut.rst_ni,
                                  reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        self.started = False
        self.cycle_count = 0
        self.in_reset = True
        self.driven = {}
        self.walking = False
        self._new_state()

    def _new_state(self):
        self.peers = {ep: Peer(ep, cores, self.local_ep, self.epoch, self.start_seq)
                      for ep, cores in self.peer_cores.items()}
        self.model = Receiver(self.log, self.local_ep, self.epoch, self.peer_cores, self.sub_eps,
                              self.num_cores, self.settings)
        self.queues = {codec.VC_DATA: deque(), codec.VC_CTRL: deque()}
        self.current = {codec.VC_DATA: None, codec.VC_CTRL: None}
        self.last_vc = None
        self.tick = None
        self.tick_pending = False
        self.ready_mark = 0
        self.due_pending = {}
        self.clear_next = 0
        self.tc_newest = {}
        self.tc_sent = {}
        self.tc_resend_at = {}
        self.tc_given_u = {}
        self.tc_ticks_given = {}
        self.tc_acked_seen = {}
        self.presented_tick = None
        self.rel_tick = None
        self.first_credit = None
        self.first_flit = None
        self.beats = []
        self.late = 0
        self.flits_given = 0

    # time

    def cycle(self):
        return self.cycle_count

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk_i)
        self.fail(f"watchdog: {what} not reached within {limit} cycles")
        raise AssertionError(f"watchdog: {what}")

    def fail(self, message):
        self.model.error(message)

    # bring-up

    def drive_settings(self):
        dut = self.dut
        dut.enable_i.value = 1
        dut.local_ep_i.value = self.local_ep
        dut.epoch_i.value = self.epoch
        dut.reset_id_i.value = 0
        dut.core_enable_i.value = (1 << self.num_cores) - 1
        dut.sub_mask_i.value = sum(1 << ep for ep in self.sub_eps)
        dut.peer_mask_i.value = sum(1 << ep for ep in self.peer_cores)
        dut.base_timeout_i.value = self.settings["base_timeout"]
        dut.ack_count_i.value = self.settings["ack_count"]
        dut.ack_age_i.value = self.settings["ack_age"]
        dut.nak_holdoff_i.value = self.settings["nak_holdoff"]
        dut.tc_resend_i.value = self.settings["tc_resend"]
        dut.tick_timeout_i.value = self.settings["tick_timeout"]
        dut.rnr_threshold_i.value = self.settings["rnr_threshold"]
        dut.rnr_pause_i.value = self.settings["rnr_pause"]
        dut.rob_reserve_i.value = self.settings["rob_reserve"]

    def drive_idle(self):
        dut = self.dut
        dut.others_init_done_i.value = 1
        dut.cur_tick_i.value = 0
        dut.tick_seen_i.value = 0
        dut.link_rx_valid_i.value = 0
        dut.link_rx_vc_i.value = 0
        dut.link_rx_last_i.value = 0
        dut.link_rx_flit_i.value = 0
        dut.ack_ready_i.value = 0
        dut.ctrl_ready_i.value = 0
        dut.tc_ack_clear_i.value = 0
        dut.restart_valid_i.value = 0
        dut.restart_peer_i.value = 0
        dut.tc_inj_enable_i.value = 0
        dut.tc_inj_mask_i.value = 0

    async def start(self):
        import cocotb
        cocotb.start_soon(Clock(self.dut.clk_i, PERIOD_PS, unit="ps").start(start_high=False))
        self.drive_settings()
        self.drive_idle()
        self.dut.walk_i.value = 0
        self.dut.rst_ni.value = 0
        await self.wait(4)
        self.check_reset_outputs()
        self.dut.rst_ni.value = 1
        self.in_reset = False
        cocotb.start_soon(self._loop())
        await self.link_up()

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("m_axis_tvalid_o", "link_rx_credit_o", "ack_valid_o", "ctrl_valid_o",
                     "tc_acked_valid_o"):
            if int(getattr(dut, name).value) != 0:
                self.fail(f"{name} active in reset")
        if int(dut.link_down_o.value) != 1:
            self.fail("link_down_o low in reset")

    async def link_up(self):
        await self.wait_until(lambda: int(self.dut.link_down_o.value) == 0, 20000, "end of init sweep")
        await self.wait(80)
        vc0 = int(self.dut.vc0_balance_o.value)
        vc1 = int(self.dut.vc1_balance_o.value)
        if self.flits_given == 0 and (vc0, vc1) != (32, 16):
            self.fail(f"credits advertised after init: VC0 {vc0}, VC1 {vc1}, expected 32 and 16")

    async def reset(self, cycles=5):
        """A reset in mid-traffic: the block and the model lose their state."""
        self.dut.rst_ni.value = 0
        self.in_reset = True
        await self.wait(1)
        self.drive_idle()
        self.driven = {}
        self.queues[codec.VC_DATA].clear()
        self.queues[codec.VC_CTRL].clear()
        self.current = {codec.VC_DATA: None, codec.VC_CTRL: None}
        await self.wait(cycles)
        self.check_reset_outputs()
        errors = self.model.errors
        self._new_state()
        self.model.errors = errors
        self.sink.clear()
        self.dut.rst_ni.value = 1
        self.in_reset = False

    # tick

    def first_tick(self, tick):
        self.tick = tick
        self._drive("cur_tick_i", tick % TICK_MOD)
        self._drive("tick_seen_i", 1)
        self.model.start(tick % TICK_MOD)
        self.model.judge(tick % TICK_MOD)
        self.rel_tick = (tick + 1) % TICK_MOD

    def next_tick(self, close=True):
        """The tick pulse: the local tick advances and every peer closes the tick that ended."""
        ended = self.tick
        self.tick += 1
        self._drive("cur_tick_i", self.tick % TICK_MOD)
        if close:
            for peer in self.peers.values():
                self.send_close(peer, ended)
        return ended

    def send_close(self, peer, tick, seqs=None, drop=None):
        if seqs is None:
            seqs = peer.close(tick)
        packet = codec.tclose_packet(self.local_ep, peer.ep, self.epoch, tick % TICK_MOD, seqs)
        self.tc_sent[peer.ep] = tick
        self.tc_resend_at[peer.ep] = self.cycle() + self.settings["tc_resend"]
        lose = self.rng.random() < self.tc_drop_p if drop is None else drop
        if not lose:
            self.queue(Item(packet, "tclose"))
        return packet

    # traffic

    def produce(self, peer_ep, core, count=None, spread=4, emit=None):
        peer = self.peers[peer_ep]
        count = count or self.rng.randint(1, codec.MAX_EVENTS)
        emit = self.tick if emit is None else emit
        ticks = [emit + self.rng.randint(1, spread) for _ in range(count)]
        sent = peer.produce(core, emit, ticks, self.serials)
        sent.queued = False
        sent.last_sent = self.cycle()
        return sent

    def produce_at(self, peer_ep, core, ticks, emit=None):
        emit = self.tick if emit is None else emit
        sent = self.peers[peer_ep].produce(core, emit, ticks, self.serials)
        sent.queued = False
        sent.last_sent = self.cycle()
        return sent

    def data_item(self, sent, epoch=None):
        peer = self.peers[sent.peer]
        ack = None
        if self.rng.random() < 0.5:
            ack = (self.rng.randrange(self.num_cores), self.rng.randrange(codec.SEQ_MOD))
        packet = peer.packet(sent, ack=ack, epoch=epoch)
        if epoch is not None:
            packet.fields["epoch_override"] = epoch
        return Item(packet, "data", sent=sent)

    def send(self, sent, network=True):
        """Hand a numbered packet to the network, which may lose, copy or reorder it."""
        if network and self.rng.random() < self.drop_p:
            sent.last_sent = self.cycle()
            return
        self.queue(self.data_item(sent), reorder=network)
        sent.queued = True
        if network and self.rng.random() < self.dup_p:
            self.queue(self.data_item(sent), reorder=True)

    def queue(self, item, reorder=False):
        queue = self.queues[item.packet.vc]
        if reorder and self.reorder_depth and queue:
            queue.insert(len(queue) - self.rng.randint(0, min(self.reorder_depth, len(queue))), item)
        else:
            queue.append(item)

    def queue_bad(self, packet, cause):
        self.queue(Item(packet, "bad", cause=cause))

    def idle(self):
        return not any(self.queues.values()) and not any(self.current.values())

    def _window_ok(self, item):
        if item.kind != "data" or item.sent is None:
            return True
        ctx = self.model.context(item.sent.peer, item.sent.core)
        ahead = (item.sent.seq - ctx.expected) % codec.SEQ_MOD
        return ahead < 32 or ahead >= codec.SEQ_MOD // 2 or getattr(item, "force", False)

    def _next_item(self, vc):
        queue = self.queues[vc]
        for index, item in enumerate(itertools.islice(queue, 0, 16)):
            if self._window_ok(item):
                del queue[index]
                return item
        return None

    def retransmit(self):
        now = self.cycle()
        for peer in self.peers.values():
            for sent in peer.unaccepted():
                if (not getattr(sent, "queued", False) and not getattr(sent, "hold", False)
                        and now - sent.last_sent > self.retx_after):
                    self.send(sent)
                    sent.last_sent = now

    def _given(self, item):
        cycle = self.cycle()
        if item.kind == "data":
            item.sent.queued = False
            item.sent.last_sent = cycle
            item.sent.given += 1
            self.model.data_given(item.sent, item.packet, cycle)
        elif item.kind == "walk":
            pass
        elif item.kind == "bad":
            self.model.bad_given(item.cause, item.packet.src)
        else:
            self.model.ctrl_given(item.packet, cycle)
            if item.packet.kind == codec.TYPE_TCLOSE:
                ep = item.packet.src
                tick = self._unwrap(item.packet.fields["tick"])
                self.tc_ticks_given.setdefault(ep, set()).add(item.packet.fields["tick"])
                if ep not in self.tc_given_u or tick > self.tc_given_u[ep]:
                    self.tc_given_u[ep] = tick
                self.due_pending.setdefault(ep, cycle)
            if item.packet.fields.get("tc_ack") is not None:
                self.tc_acked_seen.setdefault(item.packet.src, set()).add(item.packet.fields["tc_ack"])

    def _unwrap(self, tick16):
        base = self.tick if self.tick is not None else 0
        delta = (tick16 - base) % TICK_MOD
        if delta >= TICK_MOD // 2:
            delta -= TICK_MOD
        return base + delta

    async def walk(self, peer_ep, core, count, per_tick=100):
        """Move one context forward with one-event packets while the monitors rest.

        The block's own offer of a piggybacked acknowledgment and the count of
        events taken from the delivery port check the walk afterwards.
        """
        await self.settle()
        peer = self.peers[peer_ep]
        stream = peer.streams[core]
        start = stream.next_seq
        self._drive("ack_ready_i", 1)
        self._drive("ctrl_ready_i", 1)
        self._drive("walk_i", 1)
        self.walking = True
        events_before = int(self.dut.walk_events_o.value)
        sent_count = 0
        while sent_count < count:
            batch = min(per_tick, count - sent_count)
            for _ in range(batch):
                sent = self.produce(peer_ep, core, count=1, spread=1)
                stream.packets.pop(sent.seq)
                self.queue(Item(peer.packet(sent), "walk"))
            sent_count += batch
            # the path only just keeps up with one-event packets at 2 * batch + 20 cycles a tick,
            # and one cycle less failed the walk, so the pace leaves ten cycles of slack
            await ClockCycles(self.dut.clk_i, 2 * batch + 30)
            self.next_tick()
        await ClockCycles(self.dut.clk_i, 300)
        self.next_tick()
        await ClockCycles(self.dut.clk_i, 300)
        self.next_tick()
        await ClockCycles(self.dut.clk_i, 300)
        taken = int(self.dut.walk_events_o.value) - events_before
        self._drive("walk_i", 0)
        self.walking = False
        self.model.next_delivery = int(self.dut.rel_tick_o.value)
        self.rel_tick = self.model.next_delivery
        self.model.judge((self.rel_tick - 1) % TICK_MOD)
        self.due_pending.clear()
        if taken != count:
            self.fail(f"walk delivered {taken} events for {count} accepted")
        ctx = self.model.context(peer_ep, core)
        ctx.expected = stream.next_seq
        ctx.history.append((ctx.expected, 0))
        ctx.sack_index = len(ctx.history) - 1
        self.model.offer_accept(peer_ep, core)
        self.check_pb_acks()
        self.log.info("context (%d, %d) walked from %d to %d", peer_ep, core, start, stream.next_seq)

    # the cycle loop: router, transmit side and monitors

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self.dut, name).value = value

    async def _loop(self):
        dut = self.dut
        rng = self.rng
        clear_pending = 0
        falling = FallingEdge(dut.clk_i)
        while True:
            await falling
            self.cycle_count += 1
            if self.in_reset:
                continue
            cycle = self.cycle_count
            walking = self.walking

            # router
            drive = None
            choices = []
            for vc in (codec.VC_DATA, codec.VC_CTRL):
                if self.current[vc] is not None or self.queues[vc]:
                    choices.append(vc)
            if choices:
                balance = (int(dut.vc0_balance_o.value), int(dut.vc1_balance_o.value))
                choices = [vc for vc in choices if balance[vc] > 0]
            if len(choices) == 2:
                stay = self.last_vc if self.last_vc in choices else choices[0]
                if self.current[stay] is not None and rng.random() >= self.interleave:
                    choices = [stay]
                else:
                    rng.shuffle(choices)
            for vc in choices:
                if self.current[vc] is None:
                    item = self._next_item(vc)
                    if item is None:
                        continue
                    self.current[vc] = [item, 0]
                drive = vc
                break
            if drive is None:
                self._drive("link_rx_valid_i", 0)
            else:
                item, index = self.current[drive]
                flits = item.packet.flits
                self._drive("link_rx_valid_i", 1)
                self._drive("link_rx_vc_i", drive)
                dut.link_rx_flit_i.value = flits[index]
                self._drive("link_rx_last_i", int(index == len(flits) - 1))
                if self.first_flit is None:
                    self.first_flit = cycle
                self.flits_given += 1
                self.last_vc = drive
                if index == len(flits) - 1:
                    self.current[drive] = None
                    self._given(item)
                else:
                    self.current[drive][1] = index + 1
            if self.first_credit is None and int(dut.link_rx_credit_o.value):
                self.first_credit = cycle

            if walking:
                continue

            # transmit side readiness
            ack_ready = rng.random() < self.ack_ready_p
            ctrl_ready = rng.random() < self.ctrl_ready_p
            self._drive("ack_ready_i", int(ack_ready))
            self._drive("ctrl_ready_i", int(ctrl_ready))
            if ctrl_ready:
                self.ready_mark += 1
            if clear_pending:
                self._drive("tc_ack_clear_i", 0)
                clear_pending = 0

            if cycle % 64 == 0:
                self._periodic(cycle)

            if not int(dut.activity_o.value):
                continue
            self._monitor(cycle, ack_ready, ctrl_ready)
            due = int(dut.tc_ack_due_o.value)
            if due and rng.random() < 0.5:
                self._drive("tc_ack_clear_i", due)
                clear_pending = due

    def _periodic(self, cycle):
        self.model.check_requests(self.ready_mark)
        due = int(self.dut.tc_ack_due_o.value)
        for ep in [ep for ep in self.due_pending if (due >> ep) & 1]:
            del self.due_pending[ep]
        for ep, since in list(self.due_pending.items()):
            if cycle - since > 256:
                self.fail(f"tick-close from {ep} given at cycle {since} left no acknowledgment due")
                del self.due_pending[ep]
        for ep, at in list(self.tc_resend_at.items()):
            newest = self.tc_newest.get(ep)
            sent = self.tc_sent[ep]
            if newest is not None and not tick_newer(newest, sent % TICK_MOD):
                del self.tc_resend_at[ep]
            elif cycle >= at:
                self.send_close(self.peers[ep], sent, drop=False)
        self.retransmit()
        self._drain_sink()

    def _monitor(self, cycle, ack_ready, ctrl_ready):
        dut = self.dut
        model = self.model
        if int(dut.ack_valid_o.value) and ack_ready:
            model.ack_out(int(dut.ack_kind_o.value), int(dut.ack_stream_o.value),
                          int(dut.ack_seq_o.value), int(dut.ack_bitmap_o.value))
        if int(dut.ctrl_valid_o.value) and ctrl_ready:
            model.ctrl_out(int(dut.ctrl_type_o.value), int(dut.ctrl_peer_o.value),
                           int(dut.ctrl_core_o.value), int(dut.ctrl_seq_o.value),
                           int(dut.ctrl_bitmap_o.value), int(dut.ctrl_pause_o.value), cycle)
        if int(dut.tc_acked_valid_o.value):
            ep = int(dut.tc_acked_ep_o.value)
            tick = int(dut.tc_acked_tick_o.value)
            if tick not in self.tc_acked_seen.get(ep, ()):
                self.fail(f"tick-close acknowledgment from {ep} for tick {tick} that it never sent")
        if int(dut.parser_err_valid_o.value):
            model.parser_log(int(dut.parser_err_cause_o.value), int(dut.parser_err_id_o.value))
        if int(dut.rx_drop_valid_o.value):
            cause = int(dut.rx_drop_cause_o.value)
            if cause in PARSER_CAUSES:
                model.parser_drop(cause)
            else:
                model.data_outcome(cause, self.ready_mark, int(dut.rel_tick_o.value),
                                   int(dut.rob_free_o.value), self.settings["rob_reserve"])
        if int(dut.rx_accepted_o.value):
            model.data_outcome(None, self.ready_mark, int(dut.rel_tick_o.value),
                               int(dut.rob_free_o.value), self.settings["rob_reserve"])
        if int(dut.rx_err_valid_o.value):
            record = (int(dut.rx_err_cause_o.value), int(dut.rx_err_id_o.value), int(dut.rx_err_tick_o.value))
            self.rx_records.append((cycle, *record))
            if not self.allow_failure:
                self.fail(f"receive contexts logged an error {record}")
        if int(dut.peer_fail_o.value):
            self.peer_fails.append(cycle)
            if not self.allow_failure:
                self.fail("a peer was marked failed")
        if int(dut.rx_peer_failed_o.value):
            self.failed_accepts += 1
            if not self.allow_failure:
                self.fail("a packet counted as from a failed peer")
        if int(dut.tick_error_o.value) and not self.allow_failure:
            self.fail("a tick was delivered with the error flag")
        if int(dut.ecc_o.value) and not self.allow_failure:
            self.fail("memory error reported")
        if int(dut.late_event_o.value):
            self.late += 1
        newest_vector = int(dut.tc_newest_o.value)
        due = int(dut.tc_ack_due_o.value)
        for ep in self.peer_cores:
            opt = (newest_vector >> (TICK_OPT_W * ep)) & ((1 << TICK_OPT_W) - 1)
            if opt >> 16:
                tick = opt & 0xFFFF
                old = self.tc_newest.get(ep)
                if old != tick:
                    if old is not None and not tick_newer(old, tick):
                        self.fail(f"newest tick-close of {ep} went from {old} back to {tick}")
                    if tick not in self.tc_ticks_given.get(ep, ()):
                        self.fail(f"newest tick-close of {ep} is {tick}, never sent")
                    self.tc_newest[ep] = tick
                    self.peers[ep].acknowledge(self._unwrap(tick))
            if (due >> ep) & 1:
                self.due_pending.pop(ep, None)
        rel = int(dut.rel_tick_o.value)
        if self.rel_tick is not None and rel != self.rel_tick:
            if rel != (self.rel_tick + 1) % TICK_MOD:
                self.fail(f"release tick jumped from {self.rel_tick} to {rel}")
            self.rel_tick = rel
            self.model.judge((rel - 1) % TICK_MOD)
        if int(dut.m_axis_tvalid_o.value):
            tick = int(dut.m_axis_tuser_o.value) & 0xFFFF
            if tick != self.presented_tick:
                self.presented_tick = tick
                self._check_release(tick, cycle)

    def _check_release(self, tick16, cycle):
        """Before bin t+1 shows, every peer's close of t and the packets it needs were given."""
        if not self.check_release:
            return
        tick = self._unwrap(tick16)
        self.log.debug("tick %d first shown at cycle %d", tick16, cycle)
        if tick > self.tick:
            self.fail(f"tick {tick16} delivered while the local tick is {self.tick % TICK_MOD}")
        for ep, peer in self.peers.items():
            if ep in self.ignore_peers:
                continue
            given = self.tc_given_u.get(ep)
            if given is None or given < tick - 1:
                self.fail(f"tick {tick16} delivered before peer {ep} closed tick {(tick - 1) % TICK_MOD}")
            for sent in peer.unaccepted():
                if sent.emit_tick <= tick - 1:
                    self.fail(f"tick {tick16} delivered before packet peer {ep} core {sent.core} "
                              f"seq {sent.seq} emitted in tick {sent.emit_tick % TICK_MOD} was accepted")
                    break

    def _drain_sink(self):
        while not self.sink.empty():
            frame = self.sink.recv_nowait(compact=False)
            beats = []
            for beat in range(len(frame.tdata) // 16):
                data = int.from_bytes(bytes(frame.tdata[16 * beat:16 * beat + 16]), "little")
                keep = sum(bit << lane for lane, bit in enumerate(frame.tkeep[16 * beat:16 * beat + 16]))
                user = frame.tuser[16 * beat]
                beats.append((keep, data, user))
                if user >> 16:
                    self.flagged_ticks.add(user & 0xFFFF)
                    if not self.allow_failure:
                        self.fail(f"tick {user & 0xFFFF} delivered with the error flag")
            if beats:
                self.model.deliver(beats[0][2] & 0xFFFF, [(k, d, u & 0xFFFF) for k, d, u in beats])

    # checks at rest

    def check_pb_acks(self):
        vector = int(self.dut.pb_ack_o.value)
        for ep in self.peer_cores:
            word = (vector >> (PB_ACK_W * ep)) & ((1 << PB_ACK_W) - 1)
            valid, core, seq = word >> 21, (word >> 16) & 0x1F, word & 0xFFFF
            kept = self.model.offered.get(ep)
            if not kept:
                if valid:
                    self.fail(f"piggybacked acknowledgment offered to {ep} before any packet was accepted")
                continue
            first = kept[0]
            expected = self.model.context(ep, first).expected
            if not valid or (core, seq) != (first, expected):
                self.fail(f"piggybacked acknowledgment for {ep}: valid {valid} core {core} seq {seq}, "
                          f"expected core {first} seq {expected}")

    async def settle(self, cycles=300):
        await self.wait_until(self.idle, 200000, "link queues drained")
        await self.wait(cycles)
        self._drain_sink()
        model = self.model
        if model.pending_data:
            sent = model.pending_data[0][0]
            self.fail(f"{len(model.pending_data)} data packets without an outcome, first peer "
                      f"{sent.peer} core {sent.core} seq {sent.seq}")
            model.pending_data.clear()
        for (cause, src), count in model.pending_parser.items():
            if count:
                self.fail(f"{count} packets from {src} not logged for cause {cause}")
        for cause, count in model.pending_causes.items():
            if count:
                self.fail(f"{count} packets not dropped for cause {cause}")
        model.pending_parser.clear()
        model.pending_causes.clear()
        if model.expected_acks:
            self.fail(f"{len(model.expected_acks)} SACK or NAK acknowledgments not passed on, "
                      f"first {model.expected_acks[0]}")
            model.expected_acks.clear()
        if any(required for _, _, required in model.expected_pb):
            self.fail("piggybacked acknowledgments not passed on")
        model.expected_pb.clear()
        for ep, tick in model.newest.items():
            if self.tc_newest.get(ep) != tick:
                self.fail(f"newest tick-close of {ep} offered as {self.tc_newest.get(ep)}, expected {tick}")
        self.check_pb_acks()

    async def finish(self, period=200, limit_ticks=40):
        """Stop producing, tick until every packet is accepted and every tick delivered."""
        for _ in range(limit_ticks):
            await self.wait(period)
            self._drain_sink()
            done = (self.idle() and not any(True for peer in self.peers.values() for _ in peer.unaccepted())
                    and not self.model.stored
                    and self.model.next_delivery == (self.tick + 1) % TICK_MOD)
            if done:
                break
            self.next_tick()
        else:
            left = sum(1 for peer in self.peers.values() for _ in peer.unaccepted())
            self.fail(f"watchdog: traffic not delivered after {limit_ticks} ticks, {left} packets "
                      f"unaccepted, {sum(self.model.stored.values())} events held, next delivery "
                      f"{self.model.next_delivery}, local tick {self.tick % TICK_MOD}")
        await self.settle()
        if self.late != self.model.expected_late:
            self.fail(f"{self.late} late events counted, expected {self.model.expected_late}")

    def result(self):
        errors = self.model.errors
        if errors:
            shown = "\n  ".join(errors[:20])
            raise AssertionError(f"{len(errors)} mismatches:\n  {shown}")
