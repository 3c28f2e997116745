"""Cycle-level testbench for thr_tx: send-side packet read, router credits, receive side,
send contexts and a tick-close peer, all written from the unit's specification."""

import random
import zlib
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from tx_pkg import Package

CRC_MASK = 0xFFFFFFFF


def tick_newer(a, b):
    diff = (a - b) & 0xFFFF
    return diff != 0 and not diff & 0x8000


def flit_bytes(value):
    return value.to_bytes(16, "little")


def header_crc(payload_flits, header):
    data = b"".join(flit_bytes(f) for f in payload_flits) + flit_bytes(header)[:12]
    return zlib.crc32(data)


class Packet:
    """One data packet as the send side holds it in a slot."""

    def __init__(self, rng, stream, seq, nflits=None, live=1, ecc=0):
        self.stream = stream
        self.seq = seq
        self.nflits = nflits if nflits is not None else rng.randint(1, 7)
        self.nevents = rng.randint(2 * self.nflits - 1, 2 * self.nflits)
        self.emit_tick = rng.getrandbits(16)
        self.live = live
        self.ecc = ecc
        self.flits = [rng.getrandbits(128) for _ in range(self.nflits)]
        payload = b"".join(flit_bytes(f) for f in self.flits)
        self.residue = zlib.crc32(payload) ^ CRC_MASK


class Bench:
    def __init__(self, dut, seed=1, layout=False):
        self.dut = dut
        self.pkg = Package(layout)
        self.rng = random.Random(seed)
        p = self.pkg
        self.num_ep = p.NUM_ENDPOINTS
        self.num_cores = p.NUM_CORES
        self.ep_w = p.EP_W
        self.ptype = p.enums["thr_pkt_type_e"]
        self.ptype_name = {v: k for k, v in self.ptype.items()}
        self.cfg = dict(enable=1, local_ep=5, epoch=3, sub_mask=0, tc_resend=0)
        self.now = 0
        # knobs
        self.info_lat = (2, 2)
        self.flit_lat = (3, 3)
        self.req_ready_prob = 1.0
        self.flit_gap_prob = 0.0
        self.seq_ready_prob = 1.0
        self.seq_lat = (2, 2)
        self.credit_delay = (4, 4)
        self.credits_init = (32, 16)
        self.ack_drop = 0.0
        self.tclose_drop = 0.0
        self.silent = set()
        self.peer_delay = (5, 5)
        self.ack_delay = None
        self.check_pb_window = True
        self.errors = []
        self.init_done = 1
        self.pair_epoch = [self.cfg["epoch"]] * self.num_ep
        self.pair_up = [1] * self.num_ep
        self.restarting = 0
        self._reset_models()

    # state that a reset clears
    def _reset_models(self):
        self.slots = {}
        self.by_id = {}
        self.new_pending = deque()
        self.retx_pending = deque()
        self.push_log = []
        self.slot_kind = {}
        self.slot_push = {}
        self.req_cycle = {}
        self.info_cycle = {}
        self.info_q = deque()
        self.flit_q = deque()
        self.flit_held = False
        self.last_flit_time = -1
        self.ctrl_pending = deque()
        self.ctrl_log = []
        self.skip_pending = deque()
        self.skip_log = []
        self.rs_pending = deque()
        self.rs_log = []
        self.port_seen = None
        self.newest = [(0, 0)] * self.num_ep
        self.newest_hist = [[(-1, (0, 0))] for _ in range(self.num_ep)]
        self.due = [0] * self.num_ep
        self.due_set = set()
        self.pb = [(0, 0, 0)] * self.num_ep
        self.pb_hist = [[(-1, (0, 0, 0))] for _ in range(self.num_ep)]
        self.clear_log = []
        self.credit_return = [deque(), deque()]
        self.credit_init_left = list(self.credits_init)
        self.credits = [0, 0]
        self.link_open = None
        self.header_now = None
        self.pb_reports = 0
        self.link_gaps = 0
        self.starts = []
        self.packets = []
        self.flit_cycles = 0
        self.stat_counts = {}
        self.seq = {}
        self.chg_events = deque()
        self.mark_seq = {}
        self.seq_rsp_q = deque()
        self.seq_reads = []
        self.peer_newest = {}
        self.peer_req = {}
        self.peer_channel = []
        self.ack_channel = []
        self.ack_q = deque()
        self.tclose_log = []
        self.applied = []
        self.ctrl_sent_log = []
        self.pb_dirty = True
        self.newest_dirty = True
        self.cfg_dirty = True
        self.pair_dirty = True
        self.pair_hist = [[(-1, self.pair_up[e], self.pair_epoch[e])] for e in range(self.num_ep)]
        self.dropped = []

    def error(self, msg):
        self.errors.append(f"cycle {self.now}: {msg}")
        self.dut._log.error(msg)

    # setup
    async def start(self):
        # reset and inputs are set before the first rising edge, so no check samples them unset
        self.dut.rst_ni.value = 0
        self.drive_idle()
        self.clock = Clock(self.dut.clk_i, 10, unit="ns")
        self.clock.start(start_high=False)
        await self.reset()

    def drive_idle(self):
        d = self.dut
        for name in [
            "newq_valid_i", "retxq_valid_i", "rd_req_ready_i", "rd_info_valid_i",
            "rd_flit_valid_i", "ctrl_valid_i", "tc_acked_valid_i", "chg_valid_i",
            "mark_valid_i", "seq_rd_ready_i", "seq_rsp_valid_i", "skip_valid_i", "rs_tx_valid_i",
        ]:
            getattr(d, name).value = 0
        d.link_tx_credit_i.value = 0
        d.newq_i.value = 0
        d.retxq_i.value = 0
        d.rd_info_i.value = 0
        d.rd_flit_i.value = 0
        d.ctrl_i.value = 0
        d.tc_acked_ep_i.value = 0
        d.tc_acked_tick_i.value = 0
        d.chg_stream_i.value = 0
        d.mark_tick_i.value = 0
        d.seq_rsp_seq_i.value = 0
        d.tc_ack_due_i.value = 0
        d.skip_i.value = 0
        d.rs_tx_i.value = 0
        d.init_done_i.value = self.init_done
        self.write_pair()
        self.write_cfg()
        self.write_pb()
        self.write_newest()

    def write_cfg(self):
        self.dut.cfg_i.value = self.pkg.pack("thr_cfg_t", **self.cfg)

    def write_pair(self):
        word = 0
        for e in reversed(range(self.num_ep)):
            word = (word << 5) | self.pkg.pack("thr_pair_t", up=self.pair_up[e],
                                               epoch=self.pair_epoch[e])
        self.dut.pair_i.value = word
        if hasattr(self.dut, "restarting_i"):
            self.dut.restarting_i.value = self.restarting

    def set_pair_epoch(self, e, epoch):
        self.set_pair(e, self.pair_up[e], epoch)

    def set_restarting(self, e, on):
        """The resync unit's restart of pair e, from its epoch change to the end of its walks."""
        if on:
            self.restarting |= 1 << e
        else:
            self.restarting &= ~(1 << e)
        self.pair_dirty = True

    def set_pair(self, e, up, epoch=None):
        self.pair_up[e] = int(up)
        if epoch is not None:
            self.pair_epoch[e] = epoch
        self.pair_hist[e].append((self.now + 1, self.pair_up[e], self.pair_epoch[e]))
        self.pair_dirty = True

    def pair_at(self, e, t):
        return [(up, epoch) for when, up, epoch in self.pair_hist[e] if when <= t][-1]

    def pair_steady(self, e, first, last, epoch):
        """The pair was up with this epoch in every cycle from first to last."""
        if self.pair_at(e, first) != (1, epoch):
            return False
        return all((up, ep) == (1, epoch) for when, up, ep in self.pair_hist[e]
                   if first < when <= last)

    def free_unread(self, e):
        """The send side's restart: a slot of the peer not yet read is read as dead."""
        for slot, pkt in self.slots.items():
            if pkt.stream & ((1 << self.ep_w) - 1) == e and slot not in self.req_cycle:
                pkt.live = 0

    def write_pb(self):
        word = 0
        for e in reversed(range(self.num_ep)):
            v, c, s = self.pb[e]
            word = (word << 22) | self.pkg.pack("thr_pb_ack_t", valid=v, core=c, seq=s)
        self.dut.pb_ack_i.value = word

    def write_newest(self):
        word = 0
        for e in reversed(range(self.num_ep)):
            v, t = self.newest[e]
            word = (word << 17) | self.pkg.pack("thr_tick_opt_t", valid=v, tick=t)
        self.dut.tc_newest_i.value = word

    async def reset(self, cycles=3):
        await FallingEdge(self.dut.clk_i)
        self.now += 1
        self.dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.now += 1
            if int(self.dut.link_tx_valid_o.value) != 0:
                self.error("link valid during reset")
        self._reset_models()
        self.drive_idle()
        self.dut.rst_ni.value = 1

    # stimulus helpers
    def add_packet(self, slot, queue, **kw):
        stream = kw.pop("stream", self.rng.randrange(self.num_cores) << self.ep_w | self.rng.randrange(self.num_ep))
        seq = kw.pop("seq", self.rng.getrandbits(16))
        pkt = Packet(self.rng, stream, seq, **kw)
        self.slots[slot] = pkt
        self.by_id[(stream >> self.ep_w, stream & ((1 << self.ep_w) - 1), seq)] = slot
        entry = (slot, pkt.nflits)
        (self.retx_pending if queue == "retx" else self.new_pending).append(entry)
        return pkt

    # changes reach the ports in the next cycle
    def set_pb(self, e, valid, core, seq):
        self.pb[e] = (valid, core, seq)
        self.pb_hist[e].append((self.now + 1, self.pb[e]))
        self.pb_dirty = True

    def set_newest(self, e, tick, due=True):
        self.newest[e] = (1, tick)
        self.newest_hist[e].append((self.now + 1, self.newest[e]))
        self.newest_dirty = True
        if due:
            self.due[e] = 1

    def ctrl_item(self, ptype, peer, core=0, seq=0, bitmap=0, pause=0, release_tick=0,
                  epoch=None):
        """An item built now, in the pair epoch of its peer unless another is given."""
        epoch = self.pair_epoch[peer] if epoch is None else epoch
        item = dict(ptype=self.ptype[ptype], peer=peer, core=core, seq=seq, bitmap=bitmap,
                    pause=pause)
        if self.has_field("thr_ctrl_item_t", "epoch"):
            item["epoch"] = epoch
        if self.has_field("thr_ctrl_item_t", "release_tick"):
            item["release_tick"] = release_tick
        self.ctrl_pending.append(item)

    def has_field(self, struct, name):
        return any(field == name for field, _ in self.pkg.structs[struct])

    def skip_req(self, core, ep, seq, epoch=None):
        epoch = self.pair_epoch[ep] if epoch is None else epoch
        req = dict(stream=core << self.ep_w | ep, seq=seq)
        if self.has_field("thr_skip_req_t", "epoch"):
            req["epoch"] = epoch
        self.skip_pending.append(req)

    def rs_msg(self, ptype, peer, reset_id, epoch, kept):
        self.rs_pending.append(dict(ptype=self.ptype[ptype], peer=peer, reset_id=reset_id,
                                    epoch=epoch, kept=kept))

    def close_packet(self, core, ep):
        self.chg_events.append(("chg", core, ep))

    def mark(self, tick):
        self.chg_events.append(("mark", tick))

    # one clock cycle
    async def cycle(self):
        d = self.dut
        await FallingEdge(d.clk_i)
        self.now += 1
        # the router port is read before and after the inputs change; it must come from flops
        self.port_seen = self.read_port()
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles, until=None):
        for _ in range(cycles):
            await self.cycle()
            if until is not None and until():
                return True
        return False

    def read_port(self):
        d = self.dut
        return tuple(str(getattr(d, name).value) for name in
                     ("link_tx_valid_o", "link_tx_vc_o", "link_tx_last_o", "link_tx_flit_o"))

    def drive(self):
        d = self.dut
        rng = self.rng
        now = self.now
        d.init_done_i.value = self.init_done
        if self.pair_dirty:
            self.write_pair()
            self.pair_dirty = False
        if self.cfg_dirty:
            self.write_cfg()
            self.cfg_dirty = False
        if self.pb_dirty:
            self.write_pb()
            self.pb_dirty = False
        if self.newest_dirty:
            self.write_newest()
            self.newest_dirty = False

        # transmit queues
        if self.new_pending:
            slot, n = self.new_pending[0]
            d.newq_valid_i.value = 1
            d.newq_i.value = self.pkg.pack("thr_txq_entry_t", slot=slot, nflits=n)
        else:
            d.newq_valid_i.value = 0
        if self.retx_pending:
            slot, n = self.retx_pending[0]
            d.retxq_valid_i.value = 1
            d.retxq_i.value = self.pkg.pack("thr_txq_entry_t", slot=slot, nflits=n)
        else:
            d.retxq_valid_i.value = 0

        # packet read
        d.rd_req_ready_i.value = int(rng.random() < self.req_ready_prob)
        if self.info_q and self.info_q[0][0] <= now:
            _, slot = self.info_q[0]
            pkt = self.slots[slot]
            desc = self.pkg.pack("thr_desc_t", nflits=pkt.nflits, nevents=pkt.nevents,
                                 crc=pkt.residue, emit_tick=pkt.emit_tick)
            d.rd_info_i.value = self.pkg.pack("thr_pkt_info_t", live=pkt.live, ecc_err=pkt.ecc,
                                              stream=pkt.stream, seq=pkt.seq, desc=desc)
            d.rd_info_valid_i.value = 1
        else:
            d.rd_info_valid_i.value = 0
        flit_offer = self.flit_q and self.flit_q[0][0] <= now
        # a gap may only delay an offer; an offer not yet taken is held
        offered = self.flit_held
        if flit_offer and not offered and self.flit_gap_prob and rng.random() < self.flit_gap_prob:
            flit_offer = False
        if flit_offer:
            d.rd_flit_valid_i.value = 1
            d.rd_flit_i.value = self.flit_q[0][1]
        else:
            d.rd_flit_valid_i.value = 0

        # router credits
        pulses = 0
        for v in (0, 1):
            if self.credit_init_left[v]:
                self.credit_init_left[v] -= 1
                pulses |= 1 << v
            elif self.credit_return[v] and self.credit_return[v][0] <= now:
                self.credit_return[v].popleft()
                pulses |= 1 << v
        d.link_tx_credit_i.value = pulses
        self.pulses = pulses

        # receive side
        if self.ctrl_pending:
            d.ctrl_valid_i.value = 1
            d.ctrl_i.value = self.pkg.pack("thr_ctrl_item_t", **self.ctrl_pending[0])
        else:
            d.ctrl_valid_i.value = 0
        if self.skip_pending:
            d.skip_valid_i.value = 1
            d.skip_i.value = self.pkg.pack("thr_skip_req_t", **self.skip_pending[0])
        else:
            d.skip_valid_i.value = 0
        if self.rs_pending:
            d.rs_tx_valid_i.value = 1
            d.rs_tx_i.value = self.pkg.pack("thr_rs_msg_t", **self.rs_pending[0])
        else:
            d.rs_tx_valid_i.value = 0
        word = 0
        for e in range(self.num_ep):
            word |= self.due[e] << e
        d.tc_ack_due_i.value = word
        self.due_now = list(self.due)

        # acknowledgments of tick-closes from peers
        for item in list(self.ack_channel):
            if item[0] <= now:
                self.ack_channel.remove(item)
                self.ack_q.append(item[1:])
        if self.ack_q:
            e, tick = self.ack_q.popleft()
            d.tc_acked_valid_i.value = 1
            d.tc_acked_ep_i.value = e
            d.tc_acked_tick_i.value = tick
        else:
            d.tc_acked_valid_i.value = 0

        # send contexts
        d.chg_valid_i.value = 0
        d.mark_valid_i.value = 0
        if self.chg_events:
            ev = self.chg_events.popleft()
            if ev[0] == "chg":
                _, core, ep = ev
                self.seq[(core, ep)] = self.seq.get((core, ep), 0) + 1
                d.chg_valid_i.value = 1
                d.chg_stream_i.value = core << self.ep_w | ep
            else:
                tick = ev[1]
                self.mark_seq[tick] = dict(self.seq)
                d.mark_valid_i.value = 1
                d.mark_tick_i.value = tick
        d.seq_rd_ready_i.value = int(rng.random() < self.seq_ready_prob)
        if self.seq_rsp_q and self.seq_rsp_q[0][0] <= now:
            d.seq_rsp_valid_i.value = 1
            d.seq_rsp_seq_i.value = self.seq_rsp_q.popleft()[1]
        else:
            d.seq_rsp_valid_i.value = 0

    def sample(self):
        d = self.dut
        rng = self.rng
        now = self.now

        # queue pushes
        if int(d.newq_valid_i.value) and int(d.newq_ready_o.value):
            slot, _ = self.new_pending.popleft()
            self.slot_kind[slot] = "new"
            self.slot_push[slot] = now
            self.push_log.append((now, "new", slot))
        if int(d.retxq_valid_i.value) and int(d.retxq_ready_o.value):
            slot, _ = self.retx_pending.popleft()
            self.slot_kind[slot] = "retx"
            self.slot_push[slot] = now
            self.push_log.append((now, "retx", slot))

        # packet read
        if int(d.rd_req_valid_o.value) and int(d.rd_req_ready_i.value):
            if not self.init_done:
                self.error("read request before init_done")
            slot = int(d.rd_req_slot_o.value)
            pkt = self.slots[slot]
            self.req_cycle[slot] = now
            prev = self.info_q[-1][0] if self.info_q else 0
            self.info_q.append((max(prev, now + rng.randint(*self.info_lat)), slot))
            if pkt.live and not pkt.ecc:
                t = max(now + rng.randint(*self.flit_lat), self.last_flit_time + 1)
                for f in pkt.flits:
                    self.flit_q.append((t, f))
                    self.last_flit_time = t
                    t += 1
        if int(d.rd_info_valid_i.value) and int(d.rd_info_ready_o.value):
            self.info_cycle[self.info_q.popleft()[1]] = now
        self.flit_held = bool(int(d.rd_flit_valid_i.value)) and not int(d.rd_flit_ready_o.value)
        if int(d.rd_flit_valid_i.value) and int(d.rd_flit_ready_o.value):
            self.flit_q.popleft()

        # control requests
        if int(d.ctrl_valid_i.value) and int(d.ctrl_ready_o.value):
            item = self.ctrl_pending.popleft()
            self.ctrl_log.append((now, item))
        if int(d.skip_valid_i.value) and int(d.skip_ready_o.value):
            self.skip_log.append((now, self.skip_pending.popleft()))
        if int(d.rs_tx_valid_i.value) and int(d.rs_tx_ready_o.value):
            self.rs_log.append((now, self.rs_pending.popleft()))
        if self.port_seen is not None and self.read_port() != self.port_seen:
            self.error("router port changed between clock edges")
        clear = int(d.tc_ack_clear_o.value)
        if clear:
            for e in range(self.num_ep):
                if clear >> e & 1:
                    self.clear_log.append((now, e, self.newest[e]))
                    self.due[e] = 0

        # sequence reads
        if int(d.seq_rd_valid_o.value) and int(d.seq_rd_ready_i.value):
            stream = int(d.seq_rd_stream_o.value)
            core, ep = stream >> self.ep_w, stream & ((1 << self.ep_w) - 1)
            # the send contexts answer as of the marker of the read's tick
            tick = int(d.seq_rd_tick_o.value)
            marked = self.mark_seq.get(tick)
            if marked is None:
                self.error(f"sequence read for tick {tick}, which was never marked")
                marked = self.seq
            value = marked.get((core, ep), 0)
            prev = self.seq_rsp_q[-1][0] if self.seq_rsp_q else 0
            self.seq_rsp_q.append((max(prev + 1, now + rng.randint(*self.seq_lat)), value))
            self.seq_reads.append((now, core, ep, value))

        # statistics
        for name in ["data_sent_o", "retx_sent_o", "ctrl_sent_o", "flit_sent_o", "sack_sent_o",
                     "nak_sent_o", "tclose_sent_o", "rnr_sent_o", "skip_sent_o"]:
            if int(getattr(d, name).value):
                self.stat_counts[name] = self.stat_counts.get(name, 0) + 1

        # credits
        self.monitor_link()
        self.check_pb_report()
        expect = [self.credits[0], self.credits[1]]
        if int(d.vc0_credits_o.value) != expect[0] or int(d.vc1_credits_o.value) != expect[1]:
            self.error(f"credit counters {int(d.vc0_credits_o.value)},{int(d.vc1_credits_o.value)}"
                       f" expected {expect}")
        for v in (0, 1):
            if self.pulses >> v & 1:
                self.credits[v] += 1

        # peer deliveries
        for item in list(self.peer_channel):
            if item[0] <= now:
                self.peer_channel.remove(item)
                self.peer_receive(*item[1:])

    # link monitor
    def monitor_link(self):
        d = self.dut
        now = self.now
        self.header_now = None
        if not int(d.link_tx_valid_o.value):
            if self.link_open is not None:
                self.link_gaps += 1
            return
        if not self.init_done:
            self.error("flit sent before init_done")
        vc = int(d.link_tx_vc_o.value)
        last = int(d.link_tx_last_o.value)
        flit = int(d.link_tx_flit_o.value)
        self.flit_cycles += 1
        if self.credits[vc] <= 0:
            self.error(f"flit on VC{vc} without credit")
        self.credits[vc] -= 1
        self.credit_return[vc].append(now + self.rng.randint(*self.credit_delay))
        if self.link_open is None:
            need = 1 + self.packet_length(vc, flit)
            if self.credits[vc] + 1 < need:
                self.error(f"packet of {need} flits started on VC{vc} with {self.credits[vc] + 1}")
            self.link_open = dict(vc=vc, start=now, flits=[flit], need=need)
            self.header_now = (vc, flit)
            self.check_start_stats(vc, flit)
        else:
            if self.link_open["vc"] != vc:
                self.error("flits of two packets interleaved")
            self.link_open["flits"].append(flit)
        if last:
            pkt = self.link_open
            self.link_open = None
            if len(pkt["flits"]) != pkt["need"]:
                self.error(f"packet of {len(pkt['flits'])} flits, header says {pkt['need']}")
            self.packets.append(pkt)
            self.check_packet(pkt)

    def check_pb_report(self):
        """The framer reports a piggybacked acknowledgment with the header that carries it."""
        d = self.dut
        want = None
        if self.header_now is not None and self.header_now[0] == 0:
            h = self.pkg.unpack("thr_data_hdr_t", self.header_now[1])
            if h["ack_valid"]:
                want = (h["dst"], h["ack_core"], h["ack_seq"])
        got = None
        if int(d.ack_carried_valid_o.value):
            got = (int(d.ack_carried_peer_o.value), int(d.ack_carried_core_o.value),
                   int(d.ack_carried_seq_o.value))
        if got != want:
            self.error(f"piggybacked acknowledgment report {got}, header carries {want}")
        if want is not None:
            self.pb_reports += 1

    def packet_length(self, vc, flit):
        if vc == 0:
            return self.pkg.unpack("thr_data_hdr_t", flit)["nflits"]
        hdr = self.pkg.unpack("thr_ctrl_hdr_t", flit)
        if hdr["ptype"] == self.ptype["PKT_TCLOSE"]:
            return self.pkg.unpack("thr_tclose_body_t", hdr["body"])["nflits"]
        return 0

    def check_start_stats(self, vc, flit):
        d = self.dut
        ptype = flit & 0xF
        kind = None
        if vc == 0:
            hdr = self.pkg.unpack("thr_data_hdr_t", flit)
            slot = self.by_id.get((hdr["core"], hdr["dst"], hdr["seq"]))
            kind = self.slot_kind.get(slot, "unknown")
        expect = dict(
            data_sent_o=int(kind == "new"),
            retx_sent_o=int(kind == "retx"),
            ctrl_sent_o=int(vc == 1),
            sack_sent_o=int(vc == 1 and ptype == self.ptype["PKT_SACK"]),
            nak_sent_o=int(vc == 1 and ptype == self.ptype["PKT_NAK"]),
            rnr_sent_o=int(vc == 1 and ptype == self.ptype["PKT_RNR"]),
            skip_sent_o=int(vc == 1 and ptype == self.ptype["PKT_SKIP"]),
            tclose_sent_o=int(vc == 1 and ptype == self.ptype["PKT_TCLOSE"]),
            flit_sent_o=1,
        )
        for name, value in expect.items():
            if int(getattr(d, name).value) != value:
                self.error(f"{name} is {int(getattr(d, name).value)} at a header, expected {value}")
        name = self.ptype_name.get(ptype, "?") if vc else kind
        self.starts.append((self.now, name, flit))

    def check_packet(self, pkt):
        hdr_flit = pkt["flits"][0]
        payload = pkt["flits"][1:]
        crc = hdr_flit >> 96
        if crc != header_crc(payload, hdr_flit):
            self.error(f"bad CRC on VC{pkt['vc']} packet {hdr_flit:#x}")
        if pkt["vc"] == 0:
            self.check_data(pkt, hdr_flit, payload)
        else:
            self.check_ctrl(pkt, hdr_flit, payload)

    def check_data(self, pkt, hdr_flit, payload):
        h = self.pkg.unpack("thr_data_hdr_t", hdr_flit)
        key = (h["core"], h["dst"], h["seq"])
        slot = self.by_id.get(key)
        if slot is None:
            self.error(f"unknown data packet {key}")
            return
        p = self.slots[slot]
        core, ep = p.stream >> self.ep_w, p.stream & ((1 << self.ep_w) - 1)
        # a packet leaves only when its pair was up with one epoch from the cycle its
        # information was taken to its grant, the cycle before its header is on the link
        grant = pkt["start"] - 1
        taken = self.info_cycle.get(slot, grant)
        if not self.pair_steady(ep, taken, grant, h["epoch"]):
            self.error(f"slot {slot} to {ep} with epoch {h['epoch']} sent at {pkt['start']}, "
                       f"pair {self.pair_at(ep, taken)} at its read, {self.pair_at(ep, grant)} "
                       f"at its grant")
        expect = dict(ptype=self.ptype["PKT_DATA"], dst=ep, src=self.cfg["local_ep"],
                      epoch=self.pair_at(ep, grant)[1], core=core, seq=p.seq, nflits=p.nflits,
                      nevents=p.nevents, emit_tick=p.emit_tick, reserved=0)
        for k, v in expect.items():
            if h[k] != v:
                self.error(f"data header {k} = {h[k]}, expected {v}")
        if not p.live or p.ecc:
            self.error(f"slot {slot} sent although live={p.live} ecc={p.ecc}")
        if payload != p.flits:
            self.error(f"payload of slot {slot} differs")
        if self.check_pb_window:
            got = (h["ack_valid"], h["ack_core"], h["ack_seq"])
            start = self.req_cycle.get(slot, 0)
            before = [v for t, v in self.pb_hist[ep] if t <= start]
            window = before[-1:] + [v for t, v in self.pb_hist[ep] if start < t <= pkt["start"]]
            if got not in window:
                self.error(f"piggybacked ack {got} not offered for peer {ep} while slot {slot} was framed")
        self.slot_kind.pop(slot, None)

    def check_ctrl(self, pkt, hdr_flit, payload):
        h = self.pkg.unpack("thr_ctrl_hdr_t", hdr_flit)
        dst = h["dst"]
        name = self.ptype_name.get(h["ptype"])
        resync = name in ("PKT_RS_REQ", "PKT_RS_ACK", "PKT_RS_CONF")
        if h["src"] != self.cfg["local_ep"]:
            self.error(f"control header src = {h['src']}")
        if not resync and h["epoch"] != self.pair_epoch[dst]:
            self.error(f"{name} to {dst} with epoch {h['epoch']}, pair epoch {self.pair_epoch[dst]}")
        if resync:
            if payload:
                self.error(f"{name} with payload")
            if h["tc_ack_valid"] or h["tc_ack_tick"]:
                self.error(f"{name} carries a tick-close acknowledgment")
            if any(t == pkt["start"] - 1 and e == dst for t, e, _ in self.clear_log):
                self.error(f"{name} cleared the acknowledgment due to {dst}")
            self.ctrl_sent_log.append((pkt["start"], name, dst, h))
            return
        carried = (h["tc_ack_valid"], h["tc_ack_tick"])
        grant = pkt["start"] - 1
        current = [v for t, v in self.newest_hist[dst] if t <= grant][-1]
        if carried not in [v for t, v in self.newest_hist[dst] if t <= grant]:
            self.error(f"{name} to {dst} carries {carried}, never offered")
        # the acknowledgment is cleared exactly when the carried value is current
        cleared = any(t == grant and e == dst for t, e, _ in self.clear_log)
        should = carried == current and carried[0] == 1
        if cleared != should:
            self.error(f"tc_ack_clear for {dst} was {cleared}, expected {should}")
        if name == "PKT_TCLOSE":
            self.tclose_arrived(dst, h, payload, pkt["start"])
        elif name in ("PKT_SACK", "PKT_NAK", "PKT_RNR", "PKT_TC_ACK", "PKT_SKIP", "PKT_SKIP_ACK"):
            if payload:
                self.error(f"{name} with payload")
            self.ctrl_sent_log.append((pkt["start"], name, dst, h))
        else:
            self.error(f"unexpected control type {h['ptype']}")

    # tick-closes and the peer that receives them
    def tclose_arrived(self, dst, h, payload, start):
        body = self.pkg.unpack("thr_tclose_body_t", h["body"])
        mask = body["mask"]
        cores = [c for c in range(32) if mask >> c & 1]
        if body["nflits"] != (len(cores) + 7) // 8 or body["reserved"] != 0:
            self.error(f"tick-close body {body}")
        seqs = []
        for f in payload:
            seqs += [(f >> (16 * j)) & 0xFFFF for j in range(8)]
        listed = dict(zip(cores, seqs))
        if any(seqs[len(cores):]):
            self.error("unused sequence fields not zero")
        self.tclose_log.append((start, dst, body["tick"], mask, listed))
        if dst not in self.silent and self.rng.random() >= self.tclose_drop:
            delay = self.rng.randint(*self.peer_delay)
            self.peer_channel.append((self.now + delay, dst, body["tick"], listed))

    def peer_receive(self, e, tick, listed):
        newest = self.peer_newest.get(e)
        if newest is None or tick_newer(tick, newest):
            self.peer_newest[e] = tick
            req = self.peer_req.setdefault(e, {})
            req.update(listed)
            self.applied.append((self.now, e, tick))
            marked = self.mark_seq.get(tick, {})
            for c in range(self.num_cores):
                need = marked.get((c, e), 0)
                if req.get(c, 0) < need:
                    self.error(f"peer {e} closed tick {tick} with core {c} at {req.get(c, 0)},"
                               f" {need} sent before the marker")
        if self.rng.random() >= self.ack_drop:
            delay = self.rng.randint(*(self.ack_delay or self.peer_delay))
            self.ack_channel.append((self.now + delay, e, self.peer_newest[e]))

    def slot_of(self, flit):
        h = self.pkg.unpack("thr_data_hdr_t", flit)
        return self.by_id.get((h["core"], h["dst"], h["seq"]))

    def check(self):
        headers = {(p["start"], self.pkg.unpack("thr_ctrl_hdr_t", p["flits"][0])["dst"])
                   for p in self.packets if p["vc"] == 1}
        for t, e, _ in self.clear_log:
            if (t + 1, e) not in headers:
                self.error(f"tc_ack_clear for {e} at {t} without a control packet")
        assert not self.errors, "\n".join(self.errors[:20])
