"""Drivers, a reference model and checks for the send side, written from its specification."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

STREAM_W = 11
SLOT_W = 8
SEQ_W = 16
WINDOW = 32
NUM_SLOTS = 256
FLIT_W = 128
SEQ_MASK = (1 << SEQ_W) - 1
# settings below tc_resend: tick_timeout, rnr_threshold, rnr_pause, rob_reserve, silence_timeout,
# low_mark
SILENCE_LSB = 10
TC_RESEND_LSB = 94
BASE_TIMEOUT_LSB = 138
NUM_ENDPOINTS = 64
NUM_CORES = 32
EP_W = 6
PAIR_W = 5
PAIR_UP = sum(1 << (PAIR_W * p + 4) for p in range(NUM_ENDPOINTS))
RETRY_LIMIT = 7

ACK_CUM, ACK_SACK, ACK_NAK, ACK_SKIP = 0, 1, 2, 3


def pack(fields, values):
    """Pack a struct, first field in the most significant bits."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


CLOSE_T = [("marker", 1), ("tick", 16), ("stream", STREAM_W), ("slot", SLOT_W), ("nflits", 3)]
ACK_T = [("kind", 2), ("stream", STREAM_W), ("seq", SEQ_W), ("bitmap", WINDOW)]
ROW_T = [("slot", SLOT_W), ("row", 2), ("data", 2 * FLIT_W)]
DESC_T = [("nflits", 3), ("nevents", 4), ("crc", 32), ("emit_tick", 16)]
DESC_WR_T = [("slot", SLOT_W), ("desc", 55)]
TXQ_T = [("slot", SLOT_W), ("nflits", 3)]
INFO_T = [("live", 1), ("ecc_err", 1), ("stream", STREAM_W), ("seq", SEQ_W), ("desc", 55)]
RNR_T = [("peer", EP_W), ("pause", 16), ("release_tick", 16)]
SKIP_T = [("stream", STREAM_W), ("seq", SEQ_W)]
ERR_T = [("cause", 5), ("id", 16), ("tick", 16)]
ERR_RETRY_LIMIT, ERR_RETX_ECC, ERR_CTX_ECC, ERR_RESYNC_LOSS = 17, 18, 19, 22
ERR_EP_SILENT = 26
OP_SILENT = 11
MEM_RETX_DATA, MEM_RETX_DESC, MEM_SEND_CTX, MEM_WHEEL_HD, MEM_WHEEL_NX = 1, 2, 3, 4, 5


def peer_of(stream):
    return stream & ((1 << EP_W) - 1)


class PauseModel:
    """Per-endpoint pause as the specification states it: the later end wins, and an endpoint is
    quiet for one base timeout after its pause ends. A pause is taken as beginning a few cycles
    after its RNR, because a packet already handed to the scheduler still leaves."""

    LATE_START = 6

    def __init__(self, base_timeout):
        self.base_timeout = base_timeout
        self.start = {}
        self.end = {}
        self.tick = {}

    def rnr(self, cycle, peer, pause, tick=0):
        # the release tick is kept while the endpoint is quiet and never lowered
        kept = self.tick.get(peer) if self.quiet(cycle, peer) else None
        if kept is None or not tick_before(tick, kept):
            self.tick[peer] = tick
        if cycle >= self.end.get(peer, 0):
            self.start[peer] = cycle
            self.end[peer] = cycle + pause
        else:
            self.end[peer] = max(self.end[peer], cycle + pause)

    def paused(self, cycle, peer):
        return peer in self.end and self.start[peer] + self.LATE_START <= cycle < self.end[peer]

    def quiet(self, cycle, peer):
        return peer in self.end and self.start[peer] <= cycle < self.end[peer] + self.base_timeout

    def exempt(self, cycle, peer, emit_tick):
        return self.quiet(cycle, peer) and tick_before(emit_tick, self.tick[peer])


def tick_before(a, b):
    return 0 < ((b - a) & 0xFFFF) < 0x8000


class Packet:
    def __init__(self, stream, flits, tick):
        self.stream = stream
        self.flits = flits
        self.tick = tick
        self.slot = None
        self.seq = None
        self.acked = False
        self.sent = 0
        self.closed_at = None


class SendTb:
    """Cycle loop on the falling edge. Inputs set here are sampled at the next rising edge."""

    def __init__(self, dut, seed=1, base_timeout=2000, tc_resend=1024, silence=0, low_mark=0):
        self.dut = dut
        self.silence = silence
        self.low_mark = low_mark
        self.log = dut._log
        self.rng = random.Random(seed)
        self.base_timeout = base_timeout
        self.tc_resend = tc_resend
        self.cycle = 0
        self.errors = []

        # requests waiting to be driven
        self.rows = deque()
        self.descs = deque()
        self.closes = deque()
        self.acks = deque()
        self.seq_reads = deque()
        # tick that a read carries unless told: the newest marker, or before any the newest tick
        # of a packet, so that the answer is N as it was before reads carried a tick
        self.read_tick = 0
        self.marked = False
        self.want_slots = 0
        self.taken = deque()

        # framer side
        self.newq_ready = 1
        self.retxq_ready = 1
        self.flit_ready_p = 1.0
        self.info_ready = 1
        self.auto_read = True
        self.read_queue = deque()
        self.info_expect = deque()
        self.flit_expect = deque()

        # model
        self.packets = {}
        self.next_seq = {}
        self.unacked = {}
        self.next_new = {}
        self.slot_state = ["free"] * NUM_SLOTS
        self.expect_retx = set()

        # observations
        self.newq_log = []
        self.retxq_log = []
        self.info_log = []
        self.flit_cycles = []
        self.chg_log = []
        self.mark_log = []
        self.seq_rsp_log = []
        self.seq_req_log = []
        self.timeout_log = []
        self.close_log = []
        self.ack_log = []
        self.row_wr_cycles = []
        self.free_seen = 0
        self.take_log = []
        self.history = []
        self.ack_on_send = None

        # pauses, failures, skips and restarts
        self.rnrs = deque()
        self.clears = deque()
        self.restarts = deque()
        self.pause = PauseModel(base_timeout)
        self.failed = set()
        self.rnr_log = []
        self.resend_log = []
        self.skip_log = []
        self.fail_log = []
        self.fail_pulse_log = []
        self.err_log = []
        self.paused_expiry_log = []
        self.drop_log = []
        self.expect_drops = []
        self.restart_done_log = []
        self.track_backlog = False
        self.max_open = None
        # With fill set, a packet stays open for that many cycles after its take, is then queued
        # in the assembler, and reaches the close port close_lag cycles later.
        self.fill = None
        self.close_lag = 0
        self.opened = []
        self.queued = []
        self.has_close_new = hasattr(dut, "close_new_i")
        self.close_new_last = 0
        self.damaged_descs = set()
        self.ecc_info_log = []
        self.unc_log = []
        self.cor_log = []
        self.pair_down = set()
        self.dropped_acks = []
        self.inject_done_log = []
        self.backlog_at_take = []
        self.silent_pulse_log = []
        self.peer_op_log = []
        self.watch_peer_ops = False

    # setup
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 1, unit="ns").start(start_high=False))
        self.idle_inputs()
        dut.rst_ni.value = 0
        await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.wait_init()

    def idle_inputs(self):
        dut = self.dut
        dut.init_done_i.value = 0
        dut.cfg_i.value = ((self.base_timeout << BASE_TIMEOUT_LSB) | (self.tc_resend << TC_RESEND_LSB)
                           | (self.silence << SILENCE_LSB) | self.low_mark)
        for name in ("slot_take_i", "row_wr_valid_i", "desc_wr_valid_i", "close_valid_i", "ack_valid_i",
                     "rd_req_valid_i", "seq_rd_valid_i", "rnr_valid_i", "stream_clear_valid_i",
                     "restart_valid_i", "win_stream_i", "win_keep_i", "seq_rd_busy_i"):
            getattr(dut, name).value = 0
        if self.has_close_new:
            dut.close_new_i.value = 0
        for name in ("row_wr_i", "desc_wr_i", "close_i", "ack_i", "rd_req_slot_i", "seq_rd_stream_i",
                     "seq_rd_tick_i", "rnr_i",
                     "stream_clear_stream_i", "restart_peer_i"):
            getattr(dut, name).value = 0
        dut.pair_i.value = PAIR_UP
        if hasattr(dut, "restarting_i"):
            dut.restarting_i.value = 0
        dut.skip_ready_i.value = 1
        dut.inject_i.value = 0
        dut.newq_ready_i.value = 0
        dut.retxq_ready_i.value = 0
        dut.rd_info_ready_i.value = 0
        dut.rd_flit_ready_i.value = 0

    async def wait_init(self):
        dut = self.dut
        cycles = 0
        while not int(dut.init_done_o.value):
            await RisingEdge(dut.clk_i)
            cycles += 1
            assert cycles < 5000, "init sweep did not end"
        # nothing is accepted before init_done_i
        await FallingEdge(dut.clk_i)
        for name in ("slot_valid_o", "close_ready_o", "ack_ready_o", "rd_req_ready_o", "row_wr_ready_o",
                     "desc_wr_ready_o", "seq_rd_ready_o"):
            assert int(getattr(dut, name).value) == 0, f"{name} high before init_done_i"
        dut.init_done_i.value = 1
        self.init_cycle = self.cycle

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        self.__init__(dut, self.rng.randrange(1 << 30), self.base_timeout, self.tc_resend, self.silence,
                      self.low_mark)
        await self.wait_init()

    # requests
    def packet(self, stream, nflits=None, tick=0):
        nflits = nflits or self.rng.randint(1, 7)
        flits = [self.rng.getrandbits(FLIT_W) for _ in range(nflits)]
        if not self.marked:
            self.read_tick = max(self.read_tick, tick)
        return Packet(stream, flits, tick)

    def send(self, pkt):
        """Take a slot, write rows and descriptor, then close."""
        self.want_slots += 1
        self.taken.append(pkt)

    def flip_stored_bits(self, ram, index, bits):
        """Flips bits of the stored code word of one ECC RAM word, in the first macro column."""
        port = ram.g_two_port if any(k._name == "g_two_port" for k in ram) else ram.g_single_port
        macros = port.u_ram.g_macros
        first = next(k for k in macros.g_row[0].g_column[0] if k._name.startswith("g_fake"))
        depth = len(first.u_macro.u_model.mem_q)
        column = macros.g_row[index // depth].g_column[0]
        word = getattr(column, first._name).u_macro.u_model.mem_q[index % depth]
        value = int(word.value)
        for bit in bits:
            value ^= 1 << bit
        word.value = value

    def set_pair(self, peer, up):
        if up:
            self.pair_down.discard(peer)
        else:
            self.pair_down.add(peer)
        self.dut.pair_i.value = PAIR_UP & ~sum(1 << (PAIR_W * p + 4) for p in self.pair_down)

    def inject(self, mem, two_bits):
        """Arm the error injection of one memory until its next write has taken it."""
        self.dut.inject_i.value = (1 << 5) | (mem << 1) | two_bits

    def rnr(self, peer, pause, tick=0):
        self.rnrs.append((peer, pause, tick))

    def clear(self, stream):
        self.clears.append(stream)

    def restart(self, peer):
        self.restarts.append(peer)

    def ack(self, stream, seq, kind=ACK_CUM, bitmap=0):
        self.acks.append(dict(kind=kind, stream=stream, seq=seq & SEQ_MASK, bitmap=bitmap))

    def marker(self, tick):
        self.closes.append(("marker", tick))
        self.marked = True
        self.read_tick = tick

    def seq_read(self, stream, tick=None):
        self.seq_reads.append((stream, self.read_tick if tick is None else tick))

    def model_seq(self, stream):
        return self.next_seq.get(stream, 0)

    # cycle loop
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cond, limit):
        for _ in range(limit):
            if cond():
                return True
            await self.step()
        return cond()

    async def drain(self, limit=3000):
        ok = await self.run_until(
            lambda: not (self.rows or self.descs or self.closes or self.acks or self.seq_reads or self.want_slots
                         or self.read_queue or self.info_expect or self.flit_expect), limit)
        await self.run(12)
        assert ok, "requests still pending"

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        rng = self.rng

        # pulses of this cycle
        if int(dut.chg_valid_o.value):
            self.chg_log.append((self.cycle, int(dut.chg_stream_o.value)))
        if int(dut.mark_valid_o.value):
            self.mark_log.append((self.cycle, int(dut.mark_tick_o.value), len(self.chg_log)))
        if int(dut.seq_rsp_valid_o.value):
            stream = self.seq_req_log[len(self.seq_rsp_log)][1] if len(self.seq_req_log) > len(self.seq_rsp_log) else 0
            self.seq_rsp_log.append((self.cycle, int(dut.seq_rsp_seq_o.value), self.model_seq(stream)))
        if int(dut.timeout_o.value):
            self.timeout_log.append(self.cycle)
        if int(dut.paused_expiry_o.value):
            self.paused_expiry_log.append(self.cycle)
        if int(dut.fail_drop_o.value):
            self.drop_log.append((self.cycle, int(dut.fail_drop_o.value)))
        if int(dut.skip_valid_o.value) and int(dut.skip_ready_i.value):
            fields = SKIP_T
            if len(dut.skip_o) == STREAM_W + SEQ_W + 4:
                fields = SKIP_T + [("epoch", 4)]
            skip = unpack(fields, int(dut.skip_o.value))
            # every pair stays at epoch 0 in this bench
            assert skip.pop("epoch", 0) == 0, skip
            self.skip_log.append((self.cycle, skip))
        if int(dut.err_valid_o.value):
            rec = unpack(ERR_T, int(dut.err_rec_o.value))
            self.err_log.append((self.cycle, rec))
            if rec["cause"] == ERR_RETRY_LIMIT:
                self.on_fail(rec["id"])
        if int(dut.ecc_unc_o.value):
            self.unc_log.append(self.cycle)
        if int(dut.ecc_cor_o.value):
            self.cor_log.append(self.cycle)
        if int(dut.inject_done_o.value):
            self.inject_done_log.append(self.cycle)
            dut.inject_i.value = 0
        if int(dut.restart_done_o.value):
            self.restart_done_log.append(self.cycle)
        if int(dut.stream_fail_o.value):
            self.fail_pulse_log.append(self.cycle)
        if int(dut.ep_silent_o.value):
            self.silent_pulse_log.append(self.cycle)
        if self.watch_peer_ops and int(dut.u_peer.op_valid_o.value) and int(dut.u_peer.op_ready_i.value):
            op = int(dut.u_peer.op_o.value)
            self.peer_op_log.append((self.cycle, op >> (STREAM_W + 1), (op >> 1) & ((1 << STREAM_W) - 1)))
        self.free_seen = int(dut.free_slots_o.value)

        # free list
        # A close is queued in the modelled assembler before it reaches the port, and the send side
        # sees it on close_new_i. slot_valid_o follows close_new_i within the cycle, so no slot is
        # taken in a step that raises close_new_i, because the offer read here is that of the step
        # before.
        take = 0
        close_new = 0
        if self.fill is None and self.closes and self.closes[0][0] == "close":
            head = self.closes[0][1]
            if not getattr(head, "announced", False) and not (
                    any(r["slot"] == head.slot for r in self.rows)
                    or any(d["slot"] == head.slot for d in self.descs)):
                head.announced = True
                close_new = 1
        if self.fill is not None:
            for pkt in [p for p in self.opened if p.queue_at <= self.cycle][:2]:
                self.opened.remove(pkt)
                pkt.port_at = self.cycle + self.close_lag
                pkt.announced = True
                self.queued.append(pkt)
                close_new += 1
            open_count = len(self.opened)
        else:
            open_count = self.slot_state.count("assembling")
        open_ok = self.max_open is None or open_count < self.max_open
        if self.has_close_new and close_new > self.close_new_last:
            open_ok = False
        self.close_new_last = close_new
        if self.want_slots and open_ok and int(dut.slot_valid_o.value):
            slot = int(dut.slot_id_o.value)
            take = 1
            self.want_slots -= 1
            if self.slot_state[slot] != "free":
                pkt = self.packets.get(slot)
                if pkt is not None and pkt.acked and not self.reading(slot):
                    self.release(slot)
                else:
                    self.errors.append(f"cycle {self.cycle}: slot {slot} offered while {self.slot_state[slot]}")
            self.slot_state[slot] = "assembling"
            pkt = self.taken.popleft()
            pkt.slot = slot
            self.take_log.append((self.cycle, slot))
            if self.track_backlog:
                self.backlog_at_take.append((self.cycle, self.unsent_backlog() + self.queued_flits()))
            if self.fill is not None:
                pkt.queue_at = self.cycle + self.fill
                self.opened.append(pkt)
            for r in range((len(pkt.flits) + 1) // 2):
                lo = pkt.flits[2 * r]
                hi = pkt.flits[2 * r + 1] if 2 * r + 1 < len(pkt.flits) else 0
                self.rows.append(dict(slot=slot, row=r, data=(hi << FLIT_W) | lo))
            desc = pack(DESC_T, dict(nflits=len(pkt.flits), nevents=2 * len(pkt.flits), crc=slot * 77,
                                     emit_tick=pkt.tick))
            self.descs.append(dict(slot=slot, desc=desc))
            self.closes.append(("close", pkt))
        dut.slot_take_i.value = take

        # pauses, clears and restarts
        if self.rnrs:
            peer, pause, tick = self.rnrs.popleft()
            dut.rnr_valid_i.value = 1
            dut.rnr_i.value = pack(RNR_T, dict(peer=peer, pause=pause, release_tick=tick))
            self.pause.rnr(self.cycle, peer, pause, tick)
            self.rnr_log.append((self.cycle, peer, pause))
        else:
            dut.rnr_valid_i.value = 0
        if self.clears:
            dut.stream_clear_valid_i.value = 1
            stream = self.clears.popleft()
            dut.stream_clear_stream_i.value = stream
            self.failed.discard(stream)
        else:
            dut.stream_clear_valid_i.value = 0
        if self.restarts:
            dut.restart_valid_i.value = 1
            dut.restart_peer_i.value = self.restarts[0]
            if int(dut.restart_ready_o.value):
                self.on_restart(self.restarts.popleft())
        else:
            dut.restart_valid_i.value = 0

        # row writes
        if self.rows:
            dut.row_wr_valid_i.value = 1
            dut.row_wr_i.value = pack(ROW_T, self.rows[0])
            if int(dut.row_wr_ready_o.value):
                self.rows.popleft()
                self.row_wr_cycles.append(self.cycle)
        else:
            dut.row_wr_valid_i.value = 0

        # descriptor writes
        if self.descs:
            dut.desc_wr_valid_i.value = 1
            dut.desc_wr_i.value = pack(DESC_WR_T, self.descs[0])
            if int(dut.desc_wr_ready_o.value):
                self.descs.popleft()
        else:
            dut.desc_wr_valid_i.value = 0

        # closes, only after the packet's rows and descriptor went in
        close_valid = 0
        if self.closes:
            kind, item = self.closes[0]
            if kind == "marker":
                close_valid = 1
                dut.close_i.value = pack(CLOSE_T, dict(marker=1, tick=item, stream=0, slot=0, nflits=0))
            else:
                pending = any(r["slot"] == item.slot for r in self.rows) or any(
                    d["slot"] == item.slot for d in self.descs)
                if getattr(item, "port_at", None) is not None:
                    pending = pending or self.cycle < item.port_at
                pending = pending or not getattr(item, "announced", False)
                if not pending:
                    close_valid = 1
                    dut.close_i.value = pack(CLOSE_T, dict(marker=0, tick=item.tick, stream=item.stream,
                                                           slot=item.slot, nflits=len(item.flits)))
            if close_valid and int(dut.close_ready_o.value):
                self.closes.popleft()
                if item in self.queued:
                    self.queued.remove(item)
                if kind == "close":
                    self.on_close(item)
                else:
                    self.close_log.append((self.cycle, "marker", item))
        dut.close_valid_i.value = close_valid
        if self.has_close_new:
            dut.close_new_i.value = 1 if close_new == 1 else (3 if close_new == 2 else 0)

        # acknowledgments
        if self.acks:
            dut.ack_valid_i.value = 1
            dut.ack_i.value = pack(ACK_T, self.acks[0])
            if int(dut.ack_ready_o.value):
                self.on_ack(self.acks.popleft())
        else:
            dut.ack_valid_i.value = 0

        # sequence reads
        # the reads not yet taken stand for a tick-close build that still has reads to offer
        dut.seq_rd_busy_i.value = int(bool(self.seq_reads))
        if self.seq_reads:
            dut.seq_rd_valid_i.value = 1
            dut.seq_rd_stream_i.value = self.seq_reads[0][0]
            dut.seq_rd_tick_i.value = self.seq_reads[0][1]
            if int(dut.seq_rd_ready_o.value):
                stream, _ = self.seq_reads.popleft()
                self.seq_req_log.append((self.cycle, stream, self.model_seq(stream)))
        else:
            dut.seq_rd_valid_i.value = 0

        # transmit queues, retransmissions first
        newq_ready = self.newq_ready if self.auto_read else 0
        retxq_ready = self.retxq_ready if self.auto_read else 0
        if int(dut.retxq_valid_o.value) and retxq_ready:
            newq_ready = 0
        dut.newq_ready_i.value = newq_ready
        dut.retxq_ready_i.value = retxq_ready
        if int(dut.newq_valid_o.value) and newq_ready:
            self.on_newq(unpack(TXQ_T, int(dut.newq_o.value)))
        if int(dut.retxq_valid_o.value) and retxq_ready:
            self.on_retxq(unpack(TXQ_T, int(dut.retxq_o.value)))

        # packet reads
        if self.read_queue:
            dut.rd_req_valid_i.value = 1
            dut.rd_req_slot_i.value = self.read_queue[0]
            if int(dut.rd_req_ready_o.value):
                self.info_expect.append(self.read_queue.popleft())
        else:
            dut.rd_req_valid_i.value = 0

        dut.rd_info_ready_i.value = self.info_ready
        if int(dut.rd_info_valid_o.value) and self.info_ready:
            self.on_info(unpack(INFO_T, int(dut.rd_info_o.value)))

        flit_ready = 1 if rng.random() < self.flit_ready_p else 0
        dut.rd_flit_ready_i.value = flit_ready
        if int(dut.rd_flit_valid_o.value) and flit_ready:
            self.on_flit(int(dut.rd_flit_o.value))

    # model updates and checks
    def on_fail(self, stream):
        self.fail_log.append((self.cycle, stream))
        self.failed.add(stream)
        self.unacked[stream] = self.next_seq.get(stream, 0)
        self.free_stream(stream)

    def free_stream(self, stream):
        for slot, pkt in list(self.packets.items()):
            if pkt.stream == stream and self.slot_state[slot] != "assembling":
                # a packet still queued for its first transmission is read as dead later
                pkt.acked = True
                self.expect_retx.discard(slot)
                if self.slot_state[slot] == "sent" and not self.reading(slot):
                    self.release(slot)

    def on_restart(self, peer):
        self.history.append((self.cycle, "restart", peer))
        self.restart_started = self.cycle
        self.restart_loss = False
        for stream in list(self.next_seq):
            if peer_of(stream) == peer:
                if self.unacked.get(stream, 0) != self.next_seq[stream]:
                    self.restart_loss = True
                self.free_stream(stream)
                self.next_seq[stream] = 0
                self.unacked[stream] = 0
                self.next_new[stream] = 0
                self.failed.discard(stream)

    def on_close(self, pkt):
        stream = pkt.stream
        if stream in self.failed:
            self.history.append((self.cycle, "drop", stream, pkt.slot))
            self.expect_drops.append((self.cycle, 2 * len(pkt.flits)))
            self.packets[pkt.slot] = pkt
            pkt.acked = True
            self.release(pkt.slot)
            return
        pkt.seq = self.next_seq.get(stream, 0)
        self.next_seq[stream] = (pkt.seq + 1) & SEQ_MASK
        self.unacked.setdefault(stream, 0)
        self.next_new.setdefault(stream, pkt.seq)
        pkt.closed_at = self.cycle
        self.packets[pkt.slot] = pkt
        self.slot_state[pkt.slot] = "closed"
        self.close_log.append((self.cycle, "close", pkt))
        self.history.append((self.cycle, "close", stream, pkt.seq, pkt.slot))

    def on_ack(self, ack):
        self.ack_log.append((self.cycle, ack))
        self.history.append((self.cycle, "ack", ack["stream"], ack["kind"], ack["seq"], ack["bitmap"]))
        stream = ack["stream"]
        u = self.unacked.get(stream, 0)
        n = self.next_seq.get(stream, 0)
        a = ack["seq"]
        if peer_of(stream) in self.pair_down:
            # taken and dropped while the pair is down
            self.dropped_acks.append((self.cycle, ack))
            return
        if ack["kind"] == ACK_SKIP:
            return
        if ack["kind"] == ACK_NAK:
            missing = {a} | {(a + 1 + i) & SEQ_MASK for i in range(WINDOW) if ack["bitmap"] >> i & 1}
            for pkt in self.packets.values():
                if pkt.stream == stream and pkt.seq in missing and pkt.sent and not pkt.acked:
                    self.expect_retx.add(pkt.slot)
            return
        a_off = (a - u) & SEQ_MASK
        n_off = (n - u) & SEQ_MASK
        take = 0 < a_off <= n_off
        covered = set()
        if take:
            covered |= {(u + i) & SEQ_MASK for i in range(a_off)}
            self.unacked[stream] = a
        # the bitmap also counts when the cumulative value lies before U
        if ack["kind"] == ACK_SACK and (take or a_off == 0 or a_off >= 0x8000):
            covered |= {(a + 1 + i) & SEQ_MASK for i in range(WINDOW) if ack["bitmap"] >> i & 1}
        for pkt in self.packets.values():
            if pkt.stream == stream and pkt.seq in covered and not pkt.acked:
                pkt.acked = True
                self.expect_retx.discard(pkt.slot)

    def on_newq(self, entry):
        slot = entry["slot"]
        pkt = self.packets.get(slot)
        self.newq_log.append((self.cycle, slot))
        if pkt is not None:
            self.history.append((self.cycle, "newq", pkt.stream, pkt.seq, slot))
            # the output register may hold one packet when the pause begins
            if self.paused_for(pkt):
                self.errors.append(f"cycle {self.cycle}: newq slot {slot} to paused endpoint "
                                   f"{peer_of(pkt.stream)}")
            if self.slot_state[slot] == "sent" and not pkt.acked:
                # sent again at the end of a pause or at an RNR
                self.resend_log.append((self.cycle, pkt.stream, pkt.seq))
                self.slot_state[slot] = "queued"
                self.read_queue.append(slot)
                return
        if pkt is None or self.slot_state[slot] != "closed":
            self.errors.append(f"cycle {self.cycle}: newq slot {slot} not closed")
            return
        if entry["nflits"] != len(pkt.flits):
            self.errors.append(f"cycle {self.cycle}: newq slot {slot} nflits {entry['nflits']}")
        # new data leaves in sequence order, except that acknowledged packets may be skipped
        skipped = (pkt.seq - self.next_new[pkt.stream]) & SEQ_MASK
        if skipped >= 0x8000 or any(not self.seq_acked(pkt.stream, (pkt.seq - 1 - i) & SEQ_MASK)
                                     for i in range(skipped)):
            self.errors.append(f"cycle {self.cycle}: stream {pkt.stream} new seq {pkt.seq}, "
                               f"expected {self.next_new[pkt.stream]}")
        self.next_new[pkt.stream] = (pkt.seq + 1) & SEQ_MASK
        if ((pkt.seq - self.unacked[pkt.stream]) & SEQ_MASK) >= WINDOW and not pkt.acked:
            self.errors.append(f"cycle {self.cycle}: seq {pkt.seq} sent outside the window")
        self.slot_state[slot] = "queued"
        self.read_queue.append(slot)
        if self.ack_on_send == pkt.stream:
            self.ack(pkt.stream, (pkt.seq + 1) & SEQ_MASK)

    def paused_for(self, pkt):
        """The pause holds a packet unless it is exempt by its emit tick or is the packet at U."""
        peer = peer_of(pkt.stream)
        at_unacked = pkt.seq == self.unacked.get(pkt.stream, 0)
        return (self.pause.paused(self.cycle, peer) and not at_unacked
                and not self.pause.exempt(self.cycle, peer, pkt.tick))

    def on_retxq(self, entry):
        slot = entry["slot"]
        pkt = self.packets.get(slot)
        self.retxq_log.append((self.cycle, slot))
        if pkt is not None:
            self.history.append((self.cycle, "retxq", pkt.stream, pkt.seq, slot))
        if pkt is None or not pkt.sent or self.slot_state[slot] not in ("sent",):
            self.errors.append(f"cycle {self.cycle}: retxq slot {slot} not in flight")
            return
        if self.paused_for(pkt):
            self.errors.append(f"cycle {self.cycle}: retxq slot {slot} to paused endpoint")
        if entry["nflits"] != len(pkt.flits):
            self.errors.append(f"cycle {self.cycle}: retxq slot {slot} nflits {entry['nflits']}")
        self.expect_retx.discard(slot)
        self.slot_state[slot] = "queued"
        self.read_queue.append(slot)

    def on_info(self, info):
        if not self.info_expect:
            self.errors.append(f"cycle {self.cycle}: info without a request")
            return
        slot = self.info_expect.popleft()
        pkt = self.packets[slot]
        self.info_log.append((self.cycle, slot, info["live"]))
        self.history.append((self.cycle, "info", pkt.stream, pkt.seq, slot, info["live"]))
        if info["stream"] != pkt.stream or info["seq"] != pkt.seq:
            self.errors.append(f"cycle {self.cycle}: info for slot {slot} says stream {info['stream']} "
                               f"seq {info['seq']}, model {pkt.stream} {pkt.seq}")
        desc = unpack(DESC_T, info["desc"])
        if info["ecc_err"]:
            # a damaged descriptor sends no flits, the slot stays in flight
            if slot not in self.damaged_descs:
                self.errors.append(f"cycle {self.cycle}: unexpected ecc error on slot {slot}")
            self.damaged_descs.discard(slot)
            self.ecc_info_log.append((self.cycle, slot))
            self.slot_state[slot] = "sent"
            if pkt.acked:
                self.release(slot)
            return
        if desc["nflits"] != len(pkt.flits) or desc["emit_tick"] != pkt.tick or desc["crc"] != slot * 77:
            self.errors.append(f"cycle {self.cycle}: descriptor of slot {slot} wrong: {desc}")
        if info["live"]:
            pkt.sent += 1
            self.flit_expect.extend((slot, f) for f in pkt.flits)
            self.slot_state[slot] = "sent"
        else:
            if not pkt.acked:
                self.errors.append(f"cycle {self.cycle}: slot {slot} read as dead but not acknowledged")
            self.release(slot)

    def on_flit(self, flit):
        self.flit_cycles.append(self.cycle)
        if not self.flit_expect:
            self.errors.append(f"cycle {self.cycle}: flit without a packet")
            return
        slot, expected = self.flit_expect.popleft()
        if flit != expected:
            self.errors.append(f"cycle {self.cycle}: flit of slot {slot} differs")
        pkt = self.packets[slot]
        if not any(s == slot for s, _ in self.flit_expect) and pkt.acked:
            self.release(slot)

    def release(self, slot):
        self.history.append((self.cycle, "release", 0, 0, slot))
        self.slot_state[slot] = "free"
        del self.packets[slot]

    def seq_acked(self, stream, seq):
        for pkt in self.packets.values():
            if pkt.stream == stream and pkt.seq == seq:
                return pkt.acked
        return True

    def unsent_backlog(self):
        """Flits of closed packets never read, of endpoints that are not paused."""
        return sum(len(pkt.flits) + 1 for slot, pkt in self.packets.items()
                   if self.slot_state[slot] == "closed" and not pkt.acked and pkt.seq is not None
                   and not self.pause.quiet(self.cycle, peer_of(pkt.stream)))

    def queued_flits(self):
        """Flits of packets queued in the modelled assembler and not yet taken at the close port."""
        return sum(len(pkt.flits) + 1 for pkt in self.queued)

    def reading(self, slot):
        return (slot in self.read_queue or slot in self.info_expect
                or any(s == slot for s, _ in self.flit_expect))

    def in_use(self):
        """Slots the model still counts as holding a packet that is not acknowledged or still read."""
        return sum(1 for slot, pkt in self.packets.items() if not pkt.acked or self.reading(slot))

    def check(self):
        if self.errors:
            for h in self.history[-300:]:
                self.log.info(str(h))
        assert not self.errors, self.errors[:8]
