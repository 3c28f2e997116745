"""Two resync units joined by a message channel that delays, reorders, drops and repeats
resync packets. Restart handshakes are answered after random delays."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tx"))
from tx_pkg import Package  # noqa: E402

EP = (5, 9)
SILENT = 20
RESEND = 200


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.pkg = Package()
        self.num_ep = self.pkg.NUM_ENDPOINTS
        self.ptype = self.pkg.enums["thr_pkt_type_e"]
        self.name = {v: k for k, v in self.ptype.items()}
        self.now = 0
        self.errors = []
        self.enable = [0, 0]
        self.init_done = [1, 1]
        self.epoch = [3, 3]
        self.reset_id = [1, 2]
        self.mask = [1 << EP[1] | 1 << SILENT, 1 << EP[0]]
        self.resend = [RESEND, RESEND]
        self.loss = 0.0
        self.dup = 0.0
        self.block = None
        self.delay = (5, 40)
        self.tx_ready = 0.8
        self.restart_delay = (1, 30)
        self.channel = []
        self.sent = []
        self.restarts = [[], []]
        self.pending_restart = [dict(send=None, rx=None), dict(send=None, rx=None)]
        self.sw = [None, None]
        self.rx_queue = [[], []]

    def error(self, msg):
        self.errors.append(f"cycle {self.now}: {msg}")
        self.dut._log.error(msg)

    async def start(self):
        Clock(self.dut.clk_i, 10, unit="ns").start(start_high=False)
        self.dut.rst_ni.value = 0
        self.drive()
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 3

    def vec(self, values, width):
        word = 0
        for i in (1, 0):
            word = (word << width) | values[i]
        return word

    def drive(self):
        d = self.dut
        d.enable_i.value = self.vec(self.enable, 1)
        d.init_done_i.value = self.vec(self.init_done, 1)
        d.local_ep_i.value = self.vec(EP, 6)
        d.epoch_i.value = self.vec(self.epoch, 4)
        d.reset_id_i.value = self.vec(self.reset_id, 8)
        d.mask_i.value = self.vec(self.mask, self.num_ep)
        d.tc_resend_i.value = self.vec(self.resend, 16)
        ready = [int(self.rng.random() < self.tx_ready) for _ in (0, 1)]
        d.rs_tx_ready_i.value = self.vec(ready, 1)

        # channel delivery, one message per instance and cycle
        valid, msgs = [0, 0], [0, 0]
        for item in sorted(self.channel, key=lambda x: x[0]):
            t, inst, msg = item
            if t <= self.now and not valid[inst]:
                valid[inst] = 1
                msgs[inst] = self.pkg.pack("thr_rs_msg_t", **msg)
                self.channel.remove(item)
        d.rs_rx_valid_i.value = self.vec(valid, 1)
        w = self.pkg.widths["thr_rs_msg_t"]
        d.rs_rx_i.value = self.vec(msgs, w)

        # software restart, one pulse
        sv, sp = [0, 0], [0, 0]
        for inst in (0, 1):
            if self.sw[inst] is not None:
                sv[inst], sp[inst] = 1, self.sw[inst]
                self.sw[inst] = None
        d.resync_req_valid_i.value = self.vec(sv, 1)
        d.resync_req_peer_i.value = self.vec(sp, self.pkg.EP_W)

        # restart handshakes
        rdy = {"send": [0, 0], "rx": [0, 0]}
        done = {"send": [0, 0], "rx": [0, 0]}
        for inst in (0, 1):
            for side in ("send", "rx"):
                state = self.pending_restart[inst][side]
                if state is None:
                    continue
                if state["phase"] == "wait" and self.now >= state["at"]:
                    rdy[side][inst] = 1
                elif state["phase"] == "run" and self.now >= state["at"]:
                    done[side][inst] = 1
        self.drive_rdy = rdy
        d.send_restart_ready_i.value = self.vec(rdy["send"], 1)
        d.rx_restart_ready_i.value = self.vec(rdy["rx"], 1)
        d.send_restart_done_i.value = self.vec(done["send"], 1)
        d.rx_restart_done_i.value = self.vec(done["rx"], 1)
        self.drive_done = done

    def field(self, sig, inst, width):
        return (int(sig.value) >> (inst * width)) & ((1 << width) - 1)

    def sample(self):
        d = self.dut
        w = self.pkg.widths["thr_rs_msg_t"]
        for inst in (0, 1):
            if self.field(d.rs_tx_valid_o, inst, 1) and self.field(d.rs_tx_ready_i, inst, 1):
                msg = self.pkg.unpack("thr_rs_msg_t", self.field(d.rs_tx_o, inst, w))
                self.sent.append((self.now, inst, dict(msg)))
                if msg["peer"] == EP[1 - inst]:
                    copies = 0 if self.rng.random() < self.loss else 1
                    if self.block and self.block(inst, msg):
                        copies = 0
                    if copies and self.rng.random() < self.dup:
                        copies = 2
                    for _ in range(copies):
                        out = dict(msg)
                        out["peer"] = EP[inst]
                        self.channel.append((self.now + self.rng.randint(*self.delay), 1 - inst, out))
            for side, valid_sig, peer_sig in (("send", d.send_restart_valid_o, d.send_restart_peer_o),
                                              ("rx", d.rx_restart_valid_o, d.rx_restart_peer_o)):
                state = self.pending_restart[inst][side]
                valid = self.field(valid_sig, inst, 1)
                peer = self.field(peer_sig, inst, self.pkg.EP_W)
                if state is None and valid:
                    state = dict(phase="wait", at=self.now + self.rng.randint(*self.restart_delay),
                                 peer=peer)
                    self.pending_restart[inst][side] = state
                elif state is not None and state["phase"] == "wait" and self.drive_rdy[side][inst]:
                    if not valid or peer != state["peer"]:
                        self.error(f"restart {side} of {inst} dropped before ready")
                    state.update(phase="run", at=self.now + self.rng.randint(*self.restart_delay))
                elif state is not None and state["phase"] == "run" and self.drive_done[side][inst]:
                    self.pending_restart[inst][side] = None
            if self.field(d.restarted_o, inst, 1):
                self.restarts[inst].append(self.now)
        # pairs that are both up agree on the epoch
        up = [self.field(d.up_o, i, self.num_ep) >> EP[1 - i] & 1 for i in (0, 1)]
        ep = [self.epoch_of(i, EP[1 - i]) for i in (0, 1)]
        if up[0] and up[1] and ep[0] != ep[1]:
            self.error(f"pair up on both sides with epochs {ep}")
        self.up = up
        self.pair_epoch = ep

    def epoch_of(self, inst, peer):
        return (int(self.dut.epoch_o.value) >> (4 * (inst * self.num_ep + peer))) & 0xF

    async def cycle(self):
        await FallingEdge(self.dut.clk_i)
        self.now += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle()

    async def until_up(self, limit=20000):
        for _ in range(limit):
            await self.cycle()
            if all(self.up) and not self.channel:
                return
        self.error(f"pair not up after {limit} cycles, up {self.up}")

    async def reset(self, inst, reset_id, epoch):
        """Reset one instance and enable it again with new settings."""
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 3 & ~(1 << inst)
        self.enable[inst] = 0
        self.pending_restart[inst] = dict(send=None, rx=None)
        await FallingEdge(self.dut.clk_i)
        self.now += 2
        self.dut.rst_ni.value = 3
        self.reset_id[inst] = reset_id
        self.epoch[inst] = epoch
        await self.run(self.rng.randint(1, 30))
        self.enable[inst] = 1

    def check(self):
        assert not self.errors, "\n".join(self.errors[:20])


async def both_up(bench, loss=0.0):
    bench.loss = loss
    bench.enable = [1, 0]
    await bench.run(bench.rng.randint(0, 300))
    bench.enable = [1, 1]
    await bench.run(3000)
    bench.loss = 0.0
    await bench.until_up()


async def both_reset(dut, seed, loss, dup, epochs):
    bench = Bench(dut, seed)
    bench.dup = dup
    bench.epoch = list(epochs)
    bench.delay = (3, 500)
    await bench.start()
    await both_up(bench, loss)
    assert bench.pair_epoch == [epochs[1], epochs[1]], bench.pair_epoch
    assert bench.restarts == [[], []], bench.restarts
    await bench.run(2000)
    assert all(bench.up)
    bench.check()


@cocotb.test()
async def both_reset_lossless(dut):
    """Both sides reset: each answers the other, the higher endpoint's EPOCH wins, no restart."""
    await both_reset(dut, 1, 0.0, 0.0, (3, 7))


@cocotb.test()
async def both_reset_equal_epochs(dut):
    """Both sides reset with equal EPOCH, a third of the packets lost and a third repeated."""
    await both_reset(dut, 2, 0.3, 0.3, (4, 4))


@cocotb.test()
async def both_reset_lossy(dut):
    """Both sides reset, half of the packets lost and half repeated, delays up to 500 cycles."""
    await both_reset(dut, 3, 0.5, 0.5, (0, 15))


@cocotb.test()
async def one_side_reset(dut):
    """A reset of one side restarts the pair on the other once per reset id, epoch plus one."""
    bench = Bench(dut, 11)
    bench.dup = 0.4
    bench.delay = (3, 450)
    await bench.start()
    await both_up(bench, 0.2)
    epoch = bench.pair_epoch[0]
    for n, reset_id in enumerate((40, 41, 42)):
        bench.loss = 0.3
        await bench.reset(0, reset_id, bench.rng.randrange(16))
        await bench.run(3000)
        bench.loss = 0.0
        await bench.until_up()
        await bench.run(1500)
        epoch = (epoch + 1) % 16
        assert bench.pair_epoch == [epoch, epoch], (n, bench.pair_epoch, epoch)
        assert len(bench.restarts[1]) == n + 1 and not bench.restarts[0], bench.restarts
        assert all(bench.up)
    bench.check()


@cocotb.test()
async def late_copies(dut):
    """Late and repeated copies of the last handshake, and a request from before the last reset."""
    bench = Bench(dut, 12)
    await bench.start()
    await both_up(bench)
    first_life = [m for _, i, m in bench.sent if i == 1 and m["ptype"] == bench.ptype["PKT_RS_REQ"]]
    await bench.reset(1, 77, 6)
    reset_at = bench.now
    await bench.until_up()
    epoch = bench.pair_epoch[0]
    restarts = [len(r) for r in bench.restarts]
    current = [(i, m) for t, i, m in bench.sent if t >= reset_at and m["peer"] in EP]
    assert current
    for inst, msg in current:
        out = dict(msg)
        out["peer"] = EP[inst]
        bench.channel.append((bench.now + bench.rng.randint(1, 300), 1 - inst, out))
    for msg in first_life[:3]:
        out = dict(msg)
        out["peer"] = EP[1]
        bench.channel.append((bench.now + bench.rng.randint(1, 300), 0, out))
    await bench.run(3000)
    assert [len(r) for r in bench.restarts] == restarts, bench.restarts
    assert all(bench.up) and bench.pair_epoch == [epoch, epoch]
    bench.check()


@cocotb.test()
async def software_restart(dut):
    """RESYNC on one side, then on both sides at once: each side restarts once per request."""
    bench = Bench(dut, 13)
    bench.dup = 0.2
    await bench.start()
    await both_up(bench)
    epoch = bench.pair_epoch[0]
    bench.reset_id[0] = 90
    await bench.run(2)
    bench.sw[0] = EP[1]
    await bench.run(20)
    assert not bench.up[0]
    await bench.until_up()
    epoch = (epoch + 1) % 16
    assert [len(r) for r in bench.restarts] == [1, 1], bench.restarts
    assert bench.pair_epoch == [epoch, epoch]

    bench.reset_id = [91, 92]
    await bench.run(2)
    bench.sw = [EP[1], EP[0]]
    await bench.until_up()
    await bench.run(2000)
    epoch = (epoch + 1) % 16
    assert [len(r) for r in bench.restarts] == [2, 2], bench.restarts
    assert bench.pair_epoch == [epoch, epoch], bench.pair_epoch
    bench.check()


@cocotb.test()
async def crossing_resets(dut):
    """A second reset of one side while its first handshake is still open."""
    bench = Bench(dut, 14)
    bench.delay = (50, 300)
    await bench.start()
    await both_up(bench)
    epoch = bench.pair_epoch[0]
    await bench.reset(0, 60, 2)
    await bench.run(bench.rng.randint(20, 200))
    await bench.reset(0, 61, 9)
    await bench.until_up()
    await bench.run(2000)
    # The first new request restarts b and the second finds the pair not yet up again. When b
    # answered the first one, a may have come up on that epoch, so the second answer moves on.
    assert len(bench.restarts[1]) == 1 and not bench.restarts[0], bench.restarts
    answered = any(i == 1 and m["ptype"] == bench.ptype["PKT_RS_ACK"] and m["reset_id"] == 60
                   for _, i, m in bench.sent)
    allowed = [(epoch + 2) % 16] if answered else [(epoch + 1) % 16, (epoch + 2) % 16]
    assert bench.pair_epoch[0] == bench.pair_epoch[1], bench.pair_epoch
    assert bench.pair_epoch[0] in allowed, (bench.pair_epoch, answered)
    assert all(bench.up)
    bench.check()


@cocotb.test()
async def resets_in_turn(dut):
    """One side reset, then the other before the pair is up again, at random moments."""
    bench = Bench(dut, 16)
    bench.delay = (20, 250)
    bench.dup = 0.2
    await bench.start()
    await both_up(bench)
    reset_id = [10, 20]
    for round_ in range(12):
        first = round_ % 2
        for inst in (first, 1 - first):
            reset_id[inst] += 1
            await bench.reset(inst, reset_id[inst], bench.rng.randrange(16))
            await bench.run(bench.rng.randint(0, 400))
        await bench.until_up()
        await bench.run(600)
        assert all(bench.up), round_
    bench.check()


@cocotb.test()
async def resend_period(dut):
    """A request to a silent peer repeats every TC_RESEND cycles, the first after T to 2T."""
    bench = Bench(dut, 15)
    bench.tx_ready = 1.0
    await bench.start()
    bench.enable = [1, 1]
    await bench.run(6 * RESEND)
    times = [t for t, inst, m in bench.sent if inst == 0 and m["peer"] == SILENT]
    assert all(m["ptype"] == bench.ptype["PKT_RS_REQ"] for _, inst, m in bench.sent
               if inst == 0 and m["peer"] == SILENT)
    gaps = [b - a for a, b in zip(times, times[1:])]
    assert RESEND <= gaps[0] <= 2 * RESEND + 4, gaps
    assert all(RESEND - 2 <= g <= RESEND + 2 for g in gaps[1:]), gaps
    bench.check()


@cocotb.test()
async def mask_change(dut):
    """A peer taken out of the masks is down, and up again with its epoch when put back."""
    bench = Bench(dut, 17)
    await bench.start()
    await both_up(bench)
    epoch = bench.pair_epoch[0]
    bench.mask[0] &= ~(1 << EP[1])
    await bench.run(50)
    assert not bench.up[0] and bench.up[1]
    bench.mask[0] |= 1 << EP[1]
    await bench.until_up()
    await bench.run(1000)
    assert all(bench.up) and bench.pair_epoch == [epoch, epoch]
    assert bench.restarts == [[], []], bench.restarts
    bench.check()


@cocotb.test()
async def resync_while_open(dut):
    """RESYNC on one side while the other side's handshake after its reset is still open."""
    bench = Bench(dut, 18)
    bench.delay = (30, 200)
    await bench.start()
    await both_up(bench)
    await bench.reset(0, 50, 5)
    await bench.run(bench.rng.randint(5, 60))
    bench.reset_id[1] = 60
    await bench.run(1)
    bench.sw[1] = EP[0]
    await bench.until_up()
    await bench.run(2000)
    assert all(bench.up) and bench.pair_epoch[0] == bench.pair_epoch[1], bench.pair_epoch
    assert len(bench.restarts[1]) <= 1 and not bench.restarts[0], bench.restarts
    bench.check()


@cocotb.test()
async def reset_while_awaiting(dut):
    """The higher side is up, the lower still awaits its RS_CONF, and the higher side is reset
    with the same EPOCH: the new pair epoch differs from the one the old run sent data on."""
    bench = Bench(dut, 19)
    await bench.start()
    conf = bench.ptype["PKT_RS_CONF"]
    bench.block = lambda inst, msg: inst == 1 and msg["ptype"] == conf
    bench.enable = [1, 1]
    for _ in range(6000):
        await bench.cycle()
        if bench.up[1]:
            break
    await bench.run(500)
    assert bench.up == [0, 1], bench.up
    old = bench.pair_epoch[1]
    assert bench.pair_epoch[0] == old == bench.epoch[1], bench.pair_epoch
    bench.block = None
    await bench.reset(1, 70, bench.epoch[1])
    await bench.until_up()
    await bench.run(1000)
    new = (old + 1) % 16
    assert all(bench.up) and bench.pair_epoch == [new, new], (bench.pair_epoch, new)
    assert bench.restarts == [[], []], bench.restarts
    bench.check()


@cocotb.test()
async def late_answer_confirmed(dut):
    """A late RS_ACK of the closed request on each side is answered by one RS_CONF, and the
    pair stays up throughout."""
    bench = Bench(dut, 20)
    await bench.start()
    await both_up(bench)
    await bench.run(500)
    epoch = bench.pair_epoch[0]
    ack = bench.ptype["PKT_RS_ACK"]
    conf = bench.ptype["PKT_RS_CONF"]
    restarts = [len(r) for r in bench.restarts]
    start = bench.now
    for inst in (0, 1):
        msg = dict(ptype=ack, peer=EP[1 - inst], reset_id=bench.reset_id[inst], epoch=epoch,
                   kept=1)
        for delay in (5, 300):
            bench.channel.append((bench.now + delay, inst, msg))
    down = []
    for _ in range(800):
        await bench.cycle()
        if not all(bench.up):
            down.append((bench.now, list(bench.up)))
    assert not down, f"pair down after a late RS_ACK: {down[:5]}"
    confs = [(t, inst) for t, inst, m in bench.sent if t >= start and m["ptype"] == conf]
    assert [inst for _, inst in confs].count(0) == 2 and \
        [inst for _, inst in confs].count(1) == 2, confs
    others = [(t, inst, m) for t, inst, m in bench.sent
              if t >= start and m["ptype"] != conf and m["peer"] in EP]
    assert not others, others
    assert [len(r) for r in bench.restarts] == restarts, bench.restarts
    assert bench.pair_epoch == [epoch, epoch], bench.pair_epoch
    bench.check()
