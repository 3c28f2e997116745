import random

import pytest

from dv.env.network import (
    MINIMUM_CREDITS,
    NORMAL_CREDITS,
    ChannelFaults,
    PortIn,
    Router,
    SilentEndpoint,
)
from dv.model.codec import (
    TYPE_RS_ACK,
    TYPE_RS_REQ,
    TYPE_TC_ACK,
    VC_CTRL,
    VC_DATA,
    decode,
    encode_ctrl,
    encode_data,
    make_event,
)
from dv.model.silence import SilenceModel

A, B = 4, 9


class Block:
    """Stand-in for one instance: sends queued packets against credits, returns credits at once."""

    def __init__(self, ep, buffer=(32, 16)):
        self.ep = ep
        self.down = True
        self.queue = []
        self.current = None
        self.credits = [0, 0]
        self.advertise = [0, 0]
        self.buffer = buffer
        self.received = []
        self.assembling = [[], []]
        self.give_back = [0, 0]

    def come_up(self):
        self.down = False
        self.advertise = list(self.buffer)

    def inputs(self):
        inp = PortIn(link_down=int(self.down))
        if self.down:
            return inp
        for vc in (VC_DATA, VC_CTRL):
            if self.advertise[vc]:
                self.advertise[vc] -= 1
                inp.rx_credit |= 1 << vc
            elif self.give_back[vc]:
                self.give_back[vc] -= 1
                inp.rx_credit |= 1 << vc
        if self.current is None and self.queue:
            vc, flits = self.queue[0]
            if self.credits[vc] >= len(flits):
                self.queue.pop(0)
                self.current = [vc, list(flits)]
        if self.current is not None:
            vc, flits = self.current
            inp.tx_valid = 1
            inp.tx_vc = vc
            inp.tx_flit = flits.pop(0)
            inp.tx_last = int(not flits)
            self.credits[vc] -= 1
            if not flits:
                self.current = None
        return inp

    def outputs(self, out):
        for vc in (VC_DATA, VC_CTRL):
            if out.tx_credit >> vc & 1:
                self.credits[vc] += 1
        if out.rx_valid:
            self.assembling[out.rx_vc].append(out.rx_flit)
            self.give_back[out.rx_vc] += 1
            if out.rx_last:
                self.received.append((out.rx_vc, self.assembling[out.rx_vc]))
                self.assembling[out.rx_vc] = []


def run(router, blocks, cycles):
    for _ in range(cycles):
        outputs = router.step({b.ep: b.inputs() for b in blocks})
        for b in blocks:
            b.outputs(outputs[b.ep])


def data(dst, src, seq, n=3, core=0):
    events = [make_event(neuron=seq * 16 + k, tick=5, flags=k) for k in range(n)]
    return encode_data(dst, src, 0, core, seq, 4, events)


def pair(**kwargs):
    router = Router([A, B], **kwargs)
    blocks = [Block(A), Block(B)]
    for b in blocks:
        b.come_up()
    return router, blocks


def test_credits_advertised_after_link_up():
    for credits in (NORMAL_CREDITS, MINIMUM_CREDITS):
        router = Router([A], credits=credits)
        pulses = [[], []]
        router.step({A: PortIn(link_down=1)})
        assert not router.ports[A].credit_return[0]
        for _ in range(40):
            out = router.step({A: PortIn(link_down=0)})
            for vc in (0, 1):
                pulses[vc].append(out.get(A).tx_credit >> vc & 1)
        assert sum(pulses[0]) == credits[0]
        assert sum(pulses[1]) == credits[1]
        assert pulses[0][:credits[0]] == [1] * credits[0]


def test_router_counts_block_credits_and_sends_only_against_them():
    router = Router([A, B])
    b = Block(B)
    a = Block(A, buffer=(2, 1))
    a.come_up()
    b.come_up()
    for seq in range(4):
        b.queue.append((VC_DATA, data(A, B, seq, n=4)))
    seen = []
    for _ in range(200):
        outputs = router.step({A: a.inputs(), B: b.inputs()})
        seen.append(outputs[A].rx_valid)
        if outputs[A].rx_valid:
            assert router.ports[A].credits[0] >= 0
        a.outputs(outputs[A])
        b.outputs(outputs[B])
    assert len(a.received) == 4
    assert not router.errors


def test_routing_and_loopback_lossless():
    router, (a, b) = pair()
    for seq in range(10):
        a.queue.append((VC_DATA, data(B, A, seq)))
        a.queue.append((VC_DATA, data(A, A, seq, core=1)))
        b.queue.append((VC_CTRL, encode_ctrl(TYPE_TC_ACK, A, B, 0, tc_ack=seq)))
    sent, arrived = [], []
    router.on_sent.append(lambda ep, pkt, cyc: sent.append((ep, pkt)))
    router.on_arrived.append(lambda ep, pkt, cyc: arrived.append((ep, pkt)))
    run(router, [a, b], 400)
    assert not router.errors
    assert len(sent) == 30 and len(arrived) == 30
    to_b = [pkt for vc, pkt in b.received]
    assert [f for f in to_b] == [data(B, A, seq) for seq in range(10)]
    loop = [flits for vc, flits in a.received if vc == VC_DATA]
    assert loop == [data(A, A, seq, core=1) for seq in range(10)]
    ctrl = [flits for vc, flits in a.received if vc == VC_CTRL]
    assert len(ctrl) == 10


def test_bad_crc_fails_on_lossless_link():
    router, (a, b) = pair()
    flits = data(B, A, 0)
    flits[1] ^= 1 << 77
    a.queue.append((VC_DATA, flits))
    run(router, [a, b], 50)
    assert any("crc" in e for e in router.errors)


def test_flit_without_credit_is_an_error():
    router = Router([A])
    router.step({A: PortIn(link_down=0)})
    flits = data(A, A, 0, n=14)
    for _ in range(5):
        for k, flit in enumerate(flits):
            router.step({A: PortIn(link_down=0, tx_valid=1, tx_vc=0, tx_flit=flit,
                                   tx_last=int(k == len(flits) - 1))})
    assert not router.errors
    router.drain = 0.0
    for k in range(40):
        router.step({A: PortIn(link_down=0, tx_valid=1, tx_vc=0, tx_flit=flits[0], tx_last=0)})
    assert any("without a credit" in e for e in router.errors)


def test_link_down_discards_partial_packet_and_credits():
    router, (a, b) = pair()
    run(router, [a, b], 40)
    flits = data(A, B, 0)
    router.step({A: PortIn(link_down=0), B: PortIn(link_down=0, tx_valid=1, tx_flit=flits[0])})
    router.step({A: PortIn(link_down=0), B: PortIn(link_down=0, tx_valid=1, tx_flit=flits[1])})
    router.step({A: PortIn(link_down=0), B: PortIn(link_down=1)})
    assert router.discarded == 1
    assert router.ports[B].credits == [0, 0]
    out = router.step({A: PortIn(link_down=0), B: PortIn(link_down=1)})
    assert out[B].rx_valid == 0 and out[B].tx_credit == 0
    assert not router.errors
    pulses = 0
    for _ in range(40):
        pulses += router.step({A: PortIn(link_down=0), B: PortIn(link_down=0)})[B].tx_credit & 1
    assert pulses == 32


def test_sending_while_down_is_an_error():
    router = Router([A])
    router.step({A: PortIn(link_down=1, tx_valid=1)})
    router.step({A: PortIn(link_down=1, rx_credit=1)})
    assert len(router.errors) == 2


@pytest.mark.parametrize("seed", [1, 2])
def test_faults_are_repeatable(seed):
    def once():
        faults = [ChannelFaults(delay=3, jitter=20, drop=0.1, corrupt=0.1, reorder=0.1),
                  ChannelFaults(delay=3, drop=0.2)]
        router, (a, b) = pair(faults=faults, seed=seed)
        for seq in range(60):
            a.queue.append((VC_DATA, data(B, A, seq)))
            a.queue.append((VC_CTRL, encode_ctrl(TYPE_TC_ACK, B, A, 0, tc_ack=seq)))
        run(router, [a, b], 2000)
        return router.dropped, router.corrupted, [f for _, f in b.received]

    first, second = once(), once()
    assert first == second
    dropped, corrupted, received = first
    assert sum(dropped) > 0 and corrupted[0] > 0
    assert len(received) == 120 - sum(dropped)


def test_reorder_changes_order_lossless_keeps_it():
    faults = [ChannelFaults(delay=2, jitter=40), ChannelFaults()]
    router, (a, b) = pair(faults=faults, seed=3)
    for seq in range(40):
        a.queue.append((VC_DATA, data(B, A, seq)))
    run(router, [a, b], 2000)
    seqs = [(f[0] >> 25) & 0xFFFF for _, f in b.received]
    assert sorted(seqs) == list(range(40))
    assert seqs != sorted(seqs)
    assert not router.errors


def test_minimum_credits_still_move_full_packets():
    router, (a, b) = pair(credits=MINIMUM_CREDITS, seed=5, drain=0.5)
    rng = random.Random(5)
    for seq in range(30):
        a.queue.append((VC_DATA, data(B, A, seq, n=rng.randint(1, 14))))
        a.queue.append((VC_CTRL, encode_ctrl(TYPE_TC_ACK, B, A, 0, tc_ack=seq)))
    run(router, [a, b], 3000)
    assert len(b.received) == 60
    assert not router.errors


def test_chosen_drop_takes_one_copy_of_one_sequence():
    router, (a, b) = pair()
    rule = router.drop_data(A, B, core=0, seq=2)
    other = router.drop_data(A, A, core=0, seq=3)
    for seq in range(5):
        a.queue.append((VC_DATA, data(B, A, seq, core=0)))
        a.queue.append((VC_DATA, data(B, A, seq, core=1)))
    a.queue.append((VC_DATA, data(B, A, 2, core=0)))
    sent = []
    router.on_sent.append(lambda ep, pkt, cyc: sent.append(cyc))
    run(router, [a, b], 600)
    assert not router.errors
    got = [((f[0] >> 20) & 0x1F, (f[0] >> 25) & 0xFFFF) for _, f in b.received]
    assert got.count((0, 2)) == 1 and got.index((0, 2)) == len(got) - 1
    assert sorted(got) == sorted([(c, s) for c in (0, 1) for s in range(5)])
    assert len(rule.cycles) == 1 and rule.cycles[0] in sent
    assert not other.cycles and router.dropped == [0, 0]


def test_silent_endpoint_takes_everything_and_answers_only_requests():
    silent = 14
    for answers in (True, False):
        router, (a, b) = pair()
        sink = router.add_silent(SilentEndpoint(silent, epoch=6, answer_resync=answers))
        a.queue.append((VC_DATA, data(silent, A, 0)))
        a.queue.append((VC_CTRL, encode_ctrl(TYPE_RS_REQ, silent, A, 0, reset_id=0x21,
                                             new_epoch=2, kept=0)))
        b.queue.append((VC_CTRL, encode_ctrl(TYPE_RS_REQ, silent, B, 0, reset_id=0x31,
                                             new_epoch=5, kept=1)))
        run(router, [a, b], 200)
        assert not router.errors
        assert router.idle()
        assert len(sink.packets) == 3 and len(sink.data(A)) == 1
        if not answers:
            assert not a.received and not b.received
            continue
        # a has the lower id and was never up, so the answer takes the silent endpoint's EPOCH;
        # b's request was kept, so its epoch stands
        for block, reset_id, epoch in ((a, 0x21, 6), (b, 0x31, 5)):
            assert len(block.received) == 1
            pkt = decode(block.received[0][1], block.received[0][0])
            assert not pkt.errors and pkt.ptype == TYPE_RS_ACK
            assert (pkt.header["src"], pkt.body["reset_id"], pkt.body["new_epoch"],
                    pkt.body["kept"]) == (silent, reset_id, epoch, 1)


def test_silence_model_spells():
    model = SilenceModel(1000, margin=100)
    # cores 1 and 2 fail together; core 3 opens a second spell after the first has ended, and
    # a packet of core 1 after its failure is ignored
    packets = [(10, 1), (500, 2), (1100, 1), (1500, 3), (1600, 1)]
    spells, close = model.spells(packets, now=3000)
    assert [(s.start, s.end, s.cores) for s in spells] == [(10, 1010, {1, 2}), (1500, 2500, {3})]
    assert not close
    spells, close = model.spells([(10, 1), (950, 2)], now=3000)
    assert close == [(950, 2)]
    spells, close = model.spells([(10, 1)], now=1000)
    assert not spells and close == [(1000, None)]
