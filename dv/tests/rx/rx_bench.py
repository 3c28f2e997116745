"""Bench and reference model for thr_rx, written from the interface specification."""

import os
import zlib
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

# build sizes, the layout one unless the runner asks for the full one
FULL_SIZE = os.environ.get("THR_RX_SIZE") == "full"
NUM_CORES = 32 if FULL_SIZE else 8
NUM_ENDPOINTS = 64 if FULL_SIZE else 32
CORE_W = 5 if FULL_SIZE else 3
EP_W = 6 if FULL_SIZE else 5
FREE_W = 10
WINDOW = 32
SEQ_MOD = 1 << 16
CFG_W = 1 + 6 + 4 + 8 + NUM_CORES + 2 * NUM_ENDPOINTS + 16 + 4 + 8 + 16 + 16 + 24 + 2 * FREE_W + 16 + 24 + 10

PKT_NONE, PKT_DATA, PKT_SACK, PKT_NAK, PKT_RNR, PKT_TCLOSE, PKT_TC_ACK = range(7)
SWEEP_SLACK = 64
PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF, PKT_SKIP, PKT_SKIP_ACK = range(7, 12)
ACK_CUM, ACK_SACK, ACK_NAK, ACK_SKIP = 0, 1, 2, 3
RS_TYPES = (PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF)
DEFAULT_EPOCH = 2
# cycles after the last context of a restart in which an item built before it can leave the
# control queue
RESTART_ITEM_CYCLES = 40
ADM_OK, ADM_ROOM, ADM_WINDOW = 0, 1, 2

ERR = {
    "CRC": 6, "LENGTH": 7, "TYPE": 8, "FIELD": 9, "DEST": 10, "SOURCE": 11,
    "DUPLICATE": 12, "EPOCH": 13, "OUT_WINDOW": 14, "ROB_FULL": 15, "CTX_ECC": 19,
    "PEER_TIMEOUT": 20, "STREAM_SKIP": 23,
}


def pack(fields):
    """Pack (value, width) pairs, least significant first."""
    word, shift = 0, 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word |= value << shift
        shift += width
    return word


def unpack(word, fields):
    """Split a word into named fields, least significant first."""
    out = {}
    for name, width in fields:
        out[name] = word & ((1 << width) - 1)
        word >>= width
    return out


def make_event(tick, neuron=0, core=0, chip=0, payload=0, flags=0):
    return pack([(flags, 15), (payload, 8), (tick, 16), (neuron, 14), (core, 7), (chip, 4)])


def event_tick(event):
    return (event >> 23) & 0xFFFF


def crc_of(header, payload_flits):
    data = b"".join(f.to_bytes(16, "little") for f in payload_flits)
    data += (header & ((1 << 96) - 1)).to_bytes(12, "little")
    return zlib.crc32(data)


def seal(header, payload_flits, corrupt_crc=False):
    crc = crc_of(header, payload_flits)
    if corrupt_crc:
        crc ^= 1
    return [(header & ((1 << 96) - 1)) | (crc << 96)] + list(payload_flits)


class Packet:
    """One packet as flits on one virtual channel, with what the bench expects of it."""

    def __init__(self, vc, flits, kind, good=True, cause=None, src=0, **info):
        self.vc = vc
        self.flits = flits
        self.kind = kind
        self.good = good
        self.cause = cause
        self.src = src
        self.info = info


def data_packet(dst, src, core, seq, events, epoch=0, emit_tick=0, ack=None,
                nflits=None, nevents=None, reserved=0, pad=None, extra_flits=0,
                drop_flits=0, corrupt_crc=False, ptype=PKT_DATA, vc=0):
    nev = len(events) if nevents is None else nevents
    nfl = (len(events) + 1) // 2 if nflits is None else nflits
    ack_valid, ack_core, ack_seq = (1, ack[0], ack[1]) if ack else (0, 0, 0)
    header = pack([
        (ptype, 4), (dst, 6), (src, 6), (epoch, 4), (core, 5), (seq, 16), (nfl & 7, 3),
        (nev & 15, 4), (emit_tick, 16), (ack_valid, 1), (ack_core, 5), (ack_seq, 16),
        (reserved, 10),
    ])
    evs = list(events)
    if len(evs) % 2:
        evs.append(pad if pad is not None else 0)
    payload = [evs[2 * k] | (evs[2 * k + 1] << 64) for k in range(len(evs) // 2)]
    payload += [0] * extra_flits
    if drop_flits:
        payload = payload[:-drop_flits]
    flits = seal(header, payload, corrupt_crc)
    return Packet(vc, flits, "data", src=src, core=core, seq=seq, epoch=epoch,
                  emit_tick=emit_tick, events=list(events), ack=ack)


def ctrl_packet(ptype, dst, src, body=0, epoch=DEFAULT_EPOCH, tc_ack=None, payload=(), corrupt_crc=False,
                vc=1):
    tc_valid, tc_tick = (1, tc_ack) if tc_ack is not None else (0, 0)
    header = pack([(ptype, 4), (dst, 6), (src, 6), (epoch, 4), (tc_valid, 1), (tc_tick, 16),
                   (body, 59)])
    return Packet(vc, seal(header, list(payload), corrupt_crc), "ctrl", src=src, ptype=ptype,
                  tc_ack=tc_ack, epoch=epoch, body=body)


def ack_body(core, seq, bitmap, reserved=0):
    return pack([(core, 5), (seq, 16), (bitmap, 32), (reserved, 6)])


def sack_packet(dst, src, core, seq, bitmap=0, nak=False, **kw):
    pkt = ctrl_packet(PKT_NAK if nak else PKT_SACK, dst, src, ack_body(core, seq, bitmap), **kw)
    pkt.info.update(core=core, seq=seq, bitmap=bitmap)
    return pkt


def skip_packet(dst, src, core, seq, ack=False, **kw):
    pkt = ctrl_packet(PKT_SKIP_ACK if ack else PKT_SKIP, dst, src, pack([(core, 5), (seq, 16)]),
                      **kw)
    pkt.info.update(core=core, seq=seq)
    return pkt


def rnr_packet(dst, src, pause, release_tick=0, **kw):
    pkt = ctrl_packet(PKT_RNR, dst, src, pack([(pause, 16), (release_tick, 16)]), **kw)
    pkt.info.update(pause=pause, release_tick=release_tick)
    return pkt


def rs_packet(ptype, dst, src, reset_id, rs_epoch, kept, **kw):
    pkt = ctrl_packet(ptype, dst, src, pack([(reset_id, 8), (rs_epoch, 4), (kept, 1)]), **kw)
    pkt.info.update(reset_id=reset_id, rs_epoch=rs_epoch, kept=kept)
    return pkt


def tclose_packet(dst, src, tick, seqs, nflits=None, reserved=0, extra_mask=0, slot_junk=0,
                  **kw):
    """seqs maps core to its next sequence."""
    mask = extra_mask
    for core in seqs:
        mask |= 1 << core
    listed = [seqs[c] for c in sorted(seqs)]
    nfl = (len(listed) + 7) // 8 if nflits is None else nflits
    flits = []
    for k in range((len(listed) + 7) // 8):
        word = 0
        for j, value in enumerate(listed[8 * k:8 * k + 8]):
            word |= value << (16 * j)
        flits.append(word)
    if slot_junk and flits:
        flits[-1] |= slot_junk << 112
    body = pack([(tick, 16), (mask, 32), (nfl, 3), (reserved, 8)])
    pkt = ctrl_packet(PKT_TCLOSE, dst, src, body, payload=flits, **kw)
    pkt.info.update(tick=tick, seqs=dict(seqs))
    return pkt


def cfg_word(local_ep=3, epoch=DEFAULT_EPOCH, sub_mask=0, peer_mask=0, ack_count=8, ack_age=128,
             nak_holdoff=540, rnr_pause=512, tick_timeout=0, enable=1):
    fields = [
        (32, 10), (16384, 24), (0, FREE_W), (rnr_pause, 16), (0, FREE_W), (tick_timeout, 24),
        (0, 16), (nak_holdoff, 16), (ack_age, 8), (ack_count, 4), (0, 16),
        (peer_mask, NUM_ENDPOINTS), (sub_mask, NUM_ENDPOINTS),
        ((1 << NUM_CORES) - 1, NUM_CORES), (0, 8), (epoch, 4), (local_ep, 6), (enable, 1),
    ]
    return pack(fields)


ACK_FIELDS = [("bitmap", 32), ("seq", 16), ("ep", EP_W), ("core", CORE_W), ("kind", 2)]
CTRL_FIELDS = [("release_tick", 16), ("pause", 16), ("bitmap", 32), ("seq", 16), ("core", CORE_W), ("peer", EP_W),
               ("ptype", 4)]
ADM_FIELDS = [("ahead_max", 6), ("ahead_min", 6), ("emit_tick", 16), ("nevents", 4),
              ("peer", EP_W)]
ERR_FIELDS = [("tick", 16), ("id", 16), ("cause", 5)]
RNR_FIELDS = [("release_tick", 16), ("pause", 16), ("peer", EP_W)]
RS_FIELDS = [("kept", 1), ("epoch", 4), ("reset_id", 8), ("peer", EP_W), ("ptype", 4)]


def seq_add(a, b):
    return (a + b) % SEQ_MOD


class Context:
    """Receiver state of one (peer, core) as the protocol defines it."""

    def __init__(self):
        self.expected = 0
        self.received = set()
        self.lost = False
        self.states = {self.key()}
        # states of the run before a restart, with the last cycle an item built from them leaves
        self.old_states = set()
        self.old_until = -1

    def key(self):
        return self.expected, self.bitmap()

    def bitmap(self):
        bits = 0
        for i in range(WINDOW - 1):
            if seq_add(self.expected, 1 + i) in self.received:
                bits |= 1 << i
        return bits

    def missing(self):
        bits = self.bitmap()
        if bits == 0:
            return 0
        top = bits.bit_length() - 1
        return (~bits) & ((1 << top) - 1)

    def classify(self, seq, epoch, pair):
        if not pair[0] or epoch != pair[1] or self.lost:
            return "EPOCH"
        d = (seq - self.expected) % SEQ_MOD
        if d == 0:
            return "CAND"
        if 1 <= d <= WINDOW - 1:
            return "DUPLICATE" if seq in self.received else "CAND"
        back = (self.expected - seq) % SEQ_MOD
        if 1 <= back <= 32768:
            return "DUPLICATE"
        return "OUT_WINDOW"

    def accept(self, seq):
        if seq == self.expected:
            self.expected = seq_add(self.expected, 1)
            while self.expected in self.received:
                self.received.discard(self.expected)
                self.expected = seq_add(self.expected, 1)
        else:
            self.received.add(seq)
        self.states.add(self.key())

    def skip(self, seq):
        """Apply a stream-skip if it moves E forward or the context is lost."""
        d = (seq - self.expected) % SEQ_MOD
        if not (self.lost or 1 <= d <= 32767):
            return False
        self.expected = seq
        self.received.clear()
        self.lost = False
        self.states.add(self.key())
        return True


class Bench:
    """Drives thr_rx one cycle at a time from the falling edge and checks it against models."""

    def __init__(self, dut, rng, cfg):
        self.dut = dut
        self.rng = rng
        self.cfg = dict(cfg)
        self.cycle = 0
        self.ev_ready_rate = 1.0
        self.adm_ready_rate = 1.0
        self.ack_ready_rate = 1.0
        self.ctrl_ready_rate = 1.0
        self.refuse_rate = 0.0
        self.refuse_next = deque()
        self.idle_rate = 0.0
        self.rel_tick = 1
        self.rel_tick_advance = 0
        self.rel_driven = {}
        self.cur_tick = 0
        self.allow_ctx_errors = False
        self.allow_peer_fail = False
        self.reset_state()

    def reset_state(self):
        self.credits = [0, 0]
        self.new_credits = [0, 0]
        self.queues = [deque(), deque()]
        self.current = [None, None]
        self.last_vc = 1
        self.contexts = {}
        self.pending_data = deque()
        self.expect_adm = deque()
        self.expect_drop = deque()
        self.expect_parser_drop = deque()
        self.expect_events = deque()
        self.expect_pb = deque()
        self.expect_ctrl_ack = deque()
        self.pb_seen = {}
        self.adm_wait = None
        self.adm_rsp = None
        self.counts = {"accepted": 0, "events": 0, "drops": {}, "pkt_rcvd": 0, "flits": 0,
                       "ctrl": 0, "acks": 0, "parser_err": 0, "sent_flits": [0, 0],
                       "ecc_cor": 0, "ecc_unc": 0}
        self.ctrl_items = []
        self.acks = []
        self.closed_log = []
        self.nak_flit_cycle = None
        self.nak_latency = []
        self.flit_cycles = []
        self.credit_cycles = []
        self.accept_cycles = []
        self.accept_log = []
        self.tc_acked = []
        self.adm_latency = []
        self.ctx_errors = []
        self.rob_low = False
        self.rnr_owed = {}
        self.rnr_cause = set()
        self.rnr_last = {}
        self.pair = {}
        self.restarting = 0
        self.expect_ctrl_epoch = 0
        self.expect_rnr = deque()
        self.expect_rs = deque()
        self.expect_skip_ack = deque()
        self.expect_skip_log = deque()
        self.skip_flags = 0
        self.skip_applied = 0
        self.skip_rcvd = 0
        self.restart_req = None
        self.restart_done = []
        self.rnr_out = []
        self.rnr_release_ticks = []
        self.carried_next = deque()
        self.rnr_exact = 0
        self.ctrl_valid_before = False
        self.inject = 0
        self.inject_done = []
        self.peer_fails = []
        self.peer_timeouts = []
        self.failed_accepts = []
        self.closed_error_log = []

    def ctx(self, peer, core):
        return self.contexts.setdefault((peer, core), Context())

    def arm_injection(self, mem, two_bits=False):
        """ECC_INJECT as thr_inject_t: armed, memory id, two bits."""
        self.inject = (1 << 5) | (mem << 1) | int(two_bits)

    def pair_of(self, peer):
        return self.pair.get(peer, (1, self.cfg.get("epoch", DEFAULT_EPOCH)))

    def drive_pair(self):
        word = 0
        for peer in range(NUM_ENDPOINTS):
            up, epoch = self.pair_of(peer)
            word |= ((up << 4) | epoch) << (5 * peer)
        self.dut.pair_i.value = word
        if hasattr(self.dut, "restarting_i"):
            self.dut.restarting_i.value = self.restarting

    def drive_cfg(self):
        assert len(self.dut.cfg_i) == CFG_W, "settings layout changed"
        self.dut.cfg_i.value = cfg_word(**self.cfg)

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.init_done_i.value = 0
        self.drive_idle()
        self.drive_cfg()
        self.reset_state()
        await ClockCycles(dut.clk_i, cycles)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        # the top registers the AND of every unit's sweep
        while not int(dut.init_done_o.value):
            await FallingEdge(dut.clk_i)
            assert int(dut.link_rx_credit_o.value) == 0
        await FallingEdge(dut.clk_i)
        dut.init_done_i.value = 1

    def drive_idle(self):
        dut = self.dut
        dut.link_rx_valid_i.value = 0
        dut.link_rx_vc_i.value = 0
        dut.link_rx_last_i.value = 0
        dut.link_rx_flit_i.value = 0
        dut.ack_ready_i.value = 0
        dut.ctrl_ready_i.value = 0
        dut.tc_ack_clear_i.value = 0
        dut.adm_ready_i.value = 0
        dut.adm_rsp_valid_i.value = 0
        dut.adm_rsp_i.value = 0
        dut.ev_ready_i.value = 0
        dut.rob_low_i.value = 0
        self.rob_low = False
        dut.rel_tick_i.value = self.rel_tick
        self.rel_driven[self.cycle] = self.rel_tick
        dut.cur_tick_i.value = self.cur_tick
        dut.tick_seen_i.value = 0
        dut.restart_valid_i.value = 0
        dut.restart_peer_i.value = 0
        dut.inject_i.value = 0
        self.drive_carried(None)
        self.drive_pair()

    # traffic
    def send(self, pkt):
        self.queues[pkt.vc].append(pkt)

    def idle(self):
        return not any(self.queues) and self.current == [None, None]

    def _next_flit(self):
        """Pick a flit: channels alternate when both have one and a credit."""
        order = [1 - self.last_vc, self.last_vc]
        for vc in order:
            if self.credits[vc] == 0:
                continue
            if self.current[vc] is None and self.queues[vc]:
                self.current[vc] = [self.queues[vc].popleft(), 0]
            if self.current[vc] is not None:
                return vc
        return None

    def _packet_sent(self, pkt, vc):
        """A packet's tail went out: record what the design must do with it."""
        if not pkt.good:
            self.expect_parser_drop.append((ERR[pkt.cause], pkt.info.get("log_src", pkt.src)))
            return
        if pkt.kind == "data":
            pkt.info["tail_cycle"] = self.cycle
            self.pending_data.append(pkt)
            info = pkt.info
            up, pair_epoch = self.pair_of(pkt.src)
            if info["ack"] and up and info["epoch"] == pair_epoch:
                seen = (info["ack"][0], info["ack"][1])
                if self.pb_seen.get(pkt.src) != seen:
                    self.pb_seen[pkt.src] = seen
                    self.expect_pb.append((ACK_CUM, info["ack"][0], pkt.src, info["ack"][1], 0))
            return
        ptype = pkt.info.get("ptype")
        if ptype not in RS_TYPES and pkt.info.get("epoch", DEFAULT_EPOCH) != \
                self.pair_of(pkt.src)[1]:
            self.expect_ctrl_epoch += 1
            return
        if ptype == PKT_RNR:
            self.expect_rnr.append({"release_tick": (pkt.info["body"] >> 16) & 0xFFFF,
                                    "pause": pkt.info["body"] & 0xFFFF, "peer": pkt.src})
        elif ptype in RS_TYPES:
            self.expect_rs.append({"kept": pkt.info["kept"], "epoch": pkt.info["rs_epoch"],
                                   "reset_id": pkt.info["reset_id"], "peer": pkt.src,
                                   "ptype": ptype})
        elif ptype == PKT_SKIP:
            core, seq = pkt.info["body"] & 0x1F, (pkt.info["body"] >> 5) & 0xFFFF
            if self.ctx(pkt.src, core).skip(seq):
                self.expect_skip_log.append(pkt.src * NUM_CORES + core)
                self.skip_applied += 1
            self.expect_skip_ack.append((pkt.src, core, seq))
        elif ptype == PKT_SKIP_ACK:
            self.expect_ctrl_ack.append((ACK_SKIP, pkt.info["body"] & 0x1F, pkt.src,
                                         (pkt.info["body"] >> 5) & 0xFFFF, 0))
        elif ptype in (PKT_SACK, PKT_NAK):
            kind = ACK_NAK if pkt.info["ptype"] == PKT_NAK else ACK_SACK
            self.expect_ctrl_ack.append((kind, pkt.info["core"], pkt.src, pkt.info["seq"],
                                         pkt.info["bitmap"]))
            if kind == ACK_NAK:
                self.nak_flit_cycle = self.cycle

    def _decide_next(self):
        """Classify queued data packets until one needs the reorder buffer."""
        while self.pending_data and not self.expect_adm and self.adm_wait is None:
            pkt = self.pending_data.popleft()
            info = pkt.info
            ctx = self.ctx(pkt.src, info["core"])
            verdict = ctx.classify(info["seq"], info["epoch"], self.pair_of(pkt.src))
            if verdict == "CAND":
                self.expect_adm.append(pkt)
            else:
                self.expect_drop.append(ERR[verdict])

    async def step(self):
        """One cycle: sample at the falling edge, drive, wait for the next falling edge."""
        dut = self.dut
        rng = self.rng
        dut.rob_low_i.value = int(self.rob_low)
        self.drive_pair()

        # error injection, disarmed by the done pulse as the registers do
        if int(dut.inject_done_o.value):
            assert self.inject, "injection done while not armed"
            self.inject_done.append(self.cycle)
            self.inject = 0
        dut.inject_i.value = self.inject

        # restart request, held until taken
        if int(dut.restart_done_o.value):
            self.restart_done.append(self.cycle)
        if self.restart_req is not None:
            dut.restart_valid_i.value = 1
            dut.restart_peer_i.value = self.restart_req
            if int(dut.restart_ready_o.value):
                # Items built before the restart reached a context can still leave the control
                # queue after it. At the top level the pair epoch has changed by then, and the
                # control generator drops them.
                for core in range(NUM_CORES):
                    old = self.contexts.get((self.restart_req, core))
                    fresh = Context()
                    fresh.old_states = old.states if old else set()
                    fresh.old_until = self.cycle + NUM_CORES + RESTART_ITEM_CYCLES
                    self.contexts[(self.restart_req, core)] = fresh
                self.restart_req = None
        else:
            dut.restart_valid_i.value = 0

        # peer requests
        if int(dut.rnr_valid_o.value):
            got = unpack(int(dut.rnr_o.value), RNR_FIELDS)
            assert int(dut.rnr_rcvd_o.value)
            assert self.expect_rnr, f"unexpected RNR out {got}"
            want = self.expect_rnr.popleft()
            assert got == want, f"RNR out {got}, expected {want}"
            self.rnr_out.append((self.cycle, got))
        else:
            assert not int(dut.rnr_rcvd_o.value)
        if int(dut.rs_rx_valid_o.value):
            got = unpack(int(dut.rs_rx_o.value), RS_FIELDS)
            assert self.expect_rs, f"unexpected resync message {got}"
            want = self.expect_rs.popleft()
            assert got == want, f"resync message {got}, expected {want}"
        self.skip_rcvd += int(dut.skip_rcvd_o.value)
        self.skip_flags += int(dut.skip_flag_o.value)

        # credits seen now are usable from the next cycle
        credit = int(dut.link_rx_credit_o.value)
        for vc in range(2):
            if credit >> vc & 1:
                self.new_credits[vc] += 1
        if credit:
            self.credit_cycles.append(self.cycle)

        # link
        vc = None if rng.random() < self.idle_rate else self._next_flit()
        if vc is not None:
            pkt, index = self.current[vc]
            last = index == len(pkt.flits) - 1
            dut.link_rx_valid_i.value = 1
            dut.link_rx_vc_i.value = vc
            dut.link_rx_last_i.value = int(last)
            dut.link_rx_flit_i.value = pkt.flits[index]
            self.credits[vc] -= 1
            self.counts["sent_flits"][vc] += 1
            self.last_vc = vc
            self.flit_cycles.append(self.cycle)
            if last:
                self.current[vc] = None
                self._packet_sent(pkt, vc)
            else:
                self.current[vc][1] = index + 1
        else:
            dut.link_rx_valid_i.value = 0
            dut.link_rx_last_i.value = 0
        for v in range(2):
            self.credits[v] += self.new_credits[v]
            self.new_credits[v] = 0

        # admission answer, one cycle after the handshake
        if self.adm_wait is not None:
            pkt = self.adm_wait
            self.adm_wait = None
            if self.refuse_next:
                rsp = self.refuse_next.popleft()
            else:
                rsp = ADM_ROOM if rng.random() < self.refuse_rate else ADM_OK
            dut.adm_rsp_valid_i.value = 1
            dut.adm_rsp_i.value = rsp
            info = pkt.info
            if rsp == ADM_OK:
                self.ctx(pkt.src, info["core"]).accept(info["seq"])
                self.accept_log.append((self.cycle, pkt.src, info["core"], info["seq"]))
                self.expect_events.extend(info["events"])
                self.counts["accepted"] += 1
            else:
                self.expect_drop.append(ERR["ROB_FULL"])
            if rsp != ADM_OK or self.rob_low:
                self.owe_rnr(pkt.src)
        else:
            dut.adm_rsp_valid_i.value = 0

        # admission request
        adm_ready = rng.random() < self.adm_ready_rate
        dut.adm_ready_i.value = int(adm_ready)
        if int(dut.adm_valid_o.value) and adm_ready:
            adm = unpack(int(dut.adm_o.value), ADM_FIELDS)
            self._decide_next()
            assert self.expect_adm, f"unexpected admission request {adm}"
            pkt = self.expect_adm.popleft()
            info = pkt.info
            aheads = [(event_tick(e) - info["emit_tick"]) % SEQ_MOD for e in info["events"]]
            want = {"peer": pkt.src, "nevents": len(info["events"]),
                    "emit_tick": info["emit_tick"], "ahead_min": min(aheads),
                    "ahead_max": max(aheads)}
            assert adm == want, f"admission {adm}, expected {want}"
            self.adm_wait = pkt
            self.adm_latency.append(self.cycle - info["tail_cycle"])

        # events
        ev_valid = int(dut.ev_valid_o.value)
        ready0 = rng.random() < self.ev_ready_rate
        ready1 = ready0 and rng.random() < self.ev_ready_rate
        dut.ev_ready_i.value = int(ready0) | (int(ready1) << 1)
        if ev_valid:
            words = int(dut.ev_o.value)
            assert ev_valid & 1, "lane 1 without lane 0"
            taken = []
            if ready0:
                taken.append(words & ((1 << 64) - 1))
                if ev_valid & 2 and ready1:
                    taken.append(words >> 64)
            for word in taken:
                assert self.expect_events, f"unexpected event {word:#x}"
                want = self.expect_events.popleft()
                assert word == want, f"event {word:#x}, expected {want:#x}"
                self.counts["events"] += 1

        # data headers that left with a piggybacked acknowledgment
        self.drive_carried(self.carried_next.popleft() if self.carried_next else None)

        # acknowledgments to the send side
        ack_ready = rng.random() < self.ack_ready_rate
        dut.ack_ready_i.value = int(ack_ready)
        if int(dut.ack_valid_o.value) and ack_ready:
            ack = unpack(int(dut.ack_o.value), ACK_FIELDS)
            got = (ack["kind"], ack["core"], ack["ep"], ack["seq"], ack["bitmap"])
            queue = self.expect_pb if ack["kind"] == ACK_CUM else self.expect_ctrl_ack
            assert queue, f"unexpected acknowledgment {ack}"
            want = queue.popleft()
            assert got == want, f"acknowledgment {got}, expected {want}"
            self.acks.append((self.cycle, got))
            self.counts["acks"] += 1
            if ack["kind"] == ACK_NAK and self.nak_flit_cycle is not None:
                self.nak_latency.append(self.cycle - self.nak_flit_cycle)
                self.nak_flit_cycle = None

        # control items from the due scanner
        ctrl_ready = rng.random() < self.ctrl_ready_rate
        dut.ctrl_ready_i.value = int(ctrl_ready)
        if int(dut.ctrl_valid_o.value) and ctrl_ready:
            fields = CTRL_FIELDS
            if len(dut.ctrl_o) == sum(w for _, w in CTRL_FIELDS) + 4:
                fields = [("epoch", 4)] + CTRL_FIELDS
            item = unpack(int(dut.ctrl_o.value), fields)
            self.check_ctrl_item(item)
            self.ctrl_items.append((self.cycle, item))
            self.counts["ctrl"] += 1
        self.ctrl_valid_before = bool(int(dut.ctrl_valid_o.value))

        # drops and logs
        if int(dut.rx_drop_valid_o.value):
            cause = int(dut.rx_drop_cause_o.value)
            self.counts["drops"][cause] = self.counts["drops"].get(cause, 0) + 1
            if cause == ERR["EPOCH"] and self.expect_ctrl_epoch:
                assert not int(dut.parser_err_valid_o.value)
                self.expect_ctrl_epoch -= 1
            elif cause in (ERR["DUPLICATE"], ERR["EPOCH"], ERR["OUT_WINDOW"], ERR["ROB_FULL"]):
                assert not int(dut.parser_err_valid_o.value)
                self._decide_next()
                assert self.expect_drop, f"unexpected drop cause {cause}"
                want = self.expect_drop.popleft()
                assert cause == want, f"drop cause {cause}, expected {want}"
            else:
                assert self.expect_parser_drop, f"unexpected parser drop {cause}"
                want, src = self.expect_parser_drop.popleft()
                assert cause == want, f"parser drop {cause}, expected {want}"
                assert int(dut.parser_err_valid_o.value)
                rec = unpack(int(dut.parser_err_rec_o.value), ERR_FIELDS)
                assert rec == {"tick": self.cur_tick, "id": src, "cause": want}, rec
                self.counts["parser_err"] += 1
        else:
            assert not int(dut.parser_err_valid_o.value)
        if int(dut.rx_err_valid_o.value):
            rec = unpack(int(dut.rx_err_rec_o.value), ERR_FIELDS)
            if rec["cause"] == ERR["PEER_TIMEOUT"]:
                assert self.allow_peer_fail, f"peer timeout record {rec} with the timeout off"
                self.peer_timeouts.append((self.cycle, rec))
            elif rec["cause"] == ERR["STREAM_SKIP"]:
                assert self.expect_skip_log, f"unexpected stream-skip record {rec}"
                want = self.expect_skip_log.popleft()
                assert rec == {"cause": ERR["STREAM_SKIP"], "id": want, "tick": self.cur_tick}, rec
            else:
                self.ctx_errors.append(rec)
        self.counts["ecc_cor"] += int(dut.ecc_cor_o.value)
        self.counts["ecc_unc"] += int(dut.ecc_unc_o.value)
        if int(dut.peer_fail_o.value):
            assert self.allow_peer_fail, "peer failure with the tick timeout off"
            self.peer_fails.append(self.cycle)
        if int(dut.rx_peer_failed_o.value):
            self.failed_accepts.append(self.cycle)
        if int(dut.tc_acked_valid_o.value):
            self.tc_acked.append((int(dut.tc_acked_ep_o.value), int(dut.tc_acked_tick_o.value)))
        if int(dut.rx_accepted_o.value):
            self.accept_cycles.append(self.cycle)
        self.counts["pkt_rcvd"] += int(dut.pkt_rcvd_o.value)
        self.counts["flits"] += int(dut.flit_rcvd_o.value)
        closed = int(dut.closed_o.value)
        self.closed_log.append(((closed >> 16) & 1, closed & 0xFFFF))
        self.closed_error_log.append(int(dut.closed_error_o.value))

        self.rel_tick = (self.rel_tick + self.rel_tick_advance) % SEQ_MOD
        dut.rel_tick_i.value = self.rel_tick
        self.rel_driven[self.cycle] = self.rel_tick
        dut.cur_tick_i.value = self.cur_tick
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        self.cycle += 1

    def owe_rnr(self, peer):
        self.rnr_owed.setdefault(peer, self.cycle)
        self.rnr_cause.add(peer)

    def check_rnr(self, item):
        """Only to a peer that was refused or sent while rob_low_i was high, with the set pause,
        and not twice within it."""
        peer = item["peer"]
        pause = self.cfg.get("rnr_pause", 512)
        assert item["pause"] == pause, item
        assert (item["core"], item["seq"], item["bitmap"]) == (0, 0, 0), item
        assert peer in self.rnr_cause, f"RNR to peer {peer} that was never refused"
        last = self.rnr_last.get(peer)
        self.check_release_tick(item, 0 if last is None else last)
        assert last is None or self.cycle - last >= pause, \
            f"RNR to peer {peer} {self.cycle - last} cycles after the last one, pause {pause}"
        self.rnr_last[peer] = self.cycle
        owed = self.rnr_owed.get(peer)
        if owed is not None and owed < self.cycle:
            del self.rnr_owed[peer]

    def drive_carried(self, carried):
        """One report of the framer, (peer, core, seq), or None."""
        dut = self.dut
        peer, core, seq = carried if carried is not None else (0, 0, 0)
        dut.ack_carried_valid_i.value = int(carried is not None)
        dut.ack_carried_peer_i.value = peer
        dut.ack_carried_core_i.value = core
        dut.ack_carried_seq_i.value = seq

    def check_release_tick(self, item, since):
        """The release tick of the build cycle. An item that shows on an empty ctrl_o was built
        in the cycle before, others in a cycle since the last RNR to the peer."""
        if not self.ctrl_valid_before:
            want = self.rel_driven[self.cycle - 1]
            assert item["release_tick"] == want, f"RNR {item}, release tick {want} at its build"
            self.rnr_exact += 1
        else:
            seen = {self.rel_driven[c] for c in range(since, self.cycle) if c in self.rel_driven}
            assert item["release_tick"] in seen, f"RNR {item}, release ticks since {since}: {seen}"
        self.rnr_release_ticks.append(item["release_tick"])

    def check_ctrl_item(self, item):
        peer, core = item["peer"], item["core"]
        if item["ptype"] == PKT_RNR:
            self.check_rnr(item)
            return
        if item["ptype"] == PKT_SKIP_ACK:
            assert self.expect_skip_ack, f"unexpected SKIP_ACK {item}"
            want = self.expect_skip_ack.popleft()
            assert (peer, core, item["seq"], item["bitmap"], item["pause"],
                    item["release_tick"]) == (*want, 0, 0, 0), \
                f"SKIP_ACK {item}, expected {want}"
            return
        assert item["pause"] == 0 and item["release_tick"] == 0
        ctx = self.ctx(peer, core)
        states = ctx.states | (ctx.old_states if self.cycle <= ctx.old_until else set())
        if item["ptype"] == PKT_SACK:
            key = (item["seq"], item["bitmap"])
            assert key in states, f"SACK {item} matches no state of the context"
        else:
            assert item["ptype"] == PKT_NAK, item
            ok = False
            for expected, bits in states:
                if expected == item["seq"]:
                    top = bits.bit_length() - 1 if bits else 0
                    if item["bitmap"] == ((~bits) & ((1 << top) - 1) if bits else 0):
                        ok = True
            assert ok, f"NAK {item} matches no state of the context"

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000, extra=40):
        """Run until every packet is sent and every expectation is met."""
        for _ in range(limit):
            if self.idle() and not self.pending_data and not self.expect_adm and \
                    self.adm_wait is None and not self.expect_events and \
                    not self.expect_drop and not self.expect_parser_drop and \
                    not self.expect_pb and not self.expect_ctrl_ack and not self.rnr_owed and \
                    not self.expect_ctrl_epoch and not self.expect_rnr and \
                    not self.expect_rs and not self.expect_skip_ack and \
                    not self.expect_skip_log and self.restart_req is None:
                break
            await self.step()
        else:
            raise AssertionError(
                f"not drained: queues {[len(q) for q in self.queues]} pending "
                f"{len(self.pending_data)} adm {len(self.expect_adm)} events "
                f"{len(self.expect_events)} drops {list(self.expect_drop)} parser "
                f"{list(self.expect_parser_drop)} pb {list(self.expect_pb)} ctrl acks "
                f"{list(self.expect_ctrl_ack)} rnr {self.rnr_owed} ctrl epoch "
                f"{self.expect_ctrl_epoch} rnr out {list(self.expect_rnr)} rs "
                f"{list(self.expect_rs)} skip acks {list(self.expect_skip_ack)}")
        await self.run(extra)
        self._decide_next()
        assert not self.expect_adm and not self.expect_drop and not self.pending_data
        assert self.allow_ctx_errors or not self.ctx_errors, self.ctx_errors

    def credits_home(self):
        return self.credits[0] + self.new_credits[0] == 32 and \
            self.credits[1] + self.new_credits[1] == 16
