import random

import cocotb

from rx_bench import (
    PKT_DATA, PKT_NONE, PKT_RNR, PKT_RS_CONF, PKT_RS_REQ, PKT_SACK, PKT_SKIP, PKT_TC_ACK, Bench,
    ack_body, ctrl_packet, data_packet, make_event, pack, rs_packet, sack_packet, skip_packet,
    tclose_packet,
)

LOCAL = 3
EPOCH = 2
PEERS = (5, 6)
SUBS = (5, 7)
CFG = dict(local_ep=LOCAL, epoch=EPOCH, peer_mask=(1 << 5) | (1 << 6),
           sub_mask=(1 << 5) | (1 << 7), ack_count=8, ack_age=128)
EMIT = 100


def events(count, base=0):
    return [make_event(EMIT + 1 + (base + i) % 60, neuron=base + i, core=1) for i in range(count)]


def bad(pkt, cause, log_src=None):
    pkt.good = False
    pkt.cause = cause
    if log_src is not None:
        pkt.info["log_src"] = log_src
    return pkt


def corrupt_payload(pkt):
    pkt.flits[1] ^= 1 << 77
    return pkt


def bad_packets():
    """One or more packets for every cause, each with the sequence the context expects next."""
    d = dict(dst=LOCAL, src=5, core=1, epoch=EPOCH, emit_tick=EMIT)
    ack = (2, 40)
    cases = [
        # crc
        lambda s: bad(data_packet(seq=s, events=events(3), ack=ack, corrupt_crc=True, **d),
                      "CRC"),
        lambda s: bad(sack_packet(LOCAL, 5, 1, 7, corrupt_crc=True, epoch=EPOCH), "CRC"),
        lambda s: bad(corrupt_payload(data_packet(seq=s, events=events(4), **d)), "CRC"),
        lambda s: bad(corrupt_payload(tclose_packet(LOCAL, 5, 9, {0: 3, 1: 4})), "CRC"),
        # length
        lambda s: bad(data_packet(seq=s, events=events(2), extra_flits=1, ack=ack, **d),
                      "LENGTH"),
        lambda s: bad(data_packet(seq=s, events=events(4), drop_flits=1, **d), "LENGTH"),
        lambda s: bad(data_packet(seq=s, events=events(2), nevents=3, **d), "LENGTH"),
        lambda s: bad(data_packet(seq=s, events=events(1), nevents=0, **d), "LENGTH"),
        lambda s: bad(data_packet(seq=s, events=events(14), nevents=15, **d), "LENGTH"),
        lambda s: bad(data_packet(seq=s, events=events(14), extra_flits=2, **d), "LENGTH"),
        lambda s: bad(ctrl_packet(PKT_SACK, LOCAL, 5, ack_body(1, 3, 0), payload=[5]),
                      "LENGTH"),
        lambda s: bad(tclose_packet(LOCAL, 5, 9, {0: 3}, nflits=0), "LENGTH"),
        # type
        lambda s: bad(data_packet(seq=s, events=events(2), vc=1, **d), "TYPE"),
        lambda s: bad(sack_packet(LOCAL, 5, 1, 7, vc=0), "TYPE"),
        lambda s: bad(ctrl_packet(0xE, LOCAL, 5), "TYPE"),
        lambda s: bad(ctrl_packet(PKT_NONE, LOCAL, 5, vc=0), "TYPE"),
        # fields
        lambda s: bad(data_packet(seq=s, events=events(2), reserved=4, **d), "FIELD"),
        lambda s: bad(data_packet(dst=LOCAL, src=5, core=8, epoch=EPOCH, emit_tick=EMIT,
                                  seq=s, events=events(2)), "FIELD"),
        lambda s: bad(data_packet(seq=s, events=events(2), ack=(9, 1), **d), "FIELD"),
        lambda s: bad(data_packet(seq=s, events=[make_event(EMIT)], **d), "FIELD"),
        lambda s: bad(data_packet(seq=s, events=events(1) + [make_event(EMIT + 64)], **d),
                      "FIELD"),
        lambda s: bad(data_packet(seq=s, events=events(3), pad=make_event(EMIT + 2), **d),
                      "FIELD"),
        lambda s: bad(ctrl_packet(PKT_SACK, LOCAL, 5, ack_body(1, 3, 0, reserved=1)),
                      "FIELD"),
        lambda s: bad(sack_packet(LOCAL, 5, 8, 3), "FIELD"),
        lambda s: bad(ctrl_packet(PKT_TC_ACK, LOCAL, 5, body=1 << 40), "FIELD"),
        lambda s: bad(ctrl_packet(PKT_RNR, LOCAL, 5, body=pack([(10, 16), (7, 16), (1, 27)])),
                      "FIELD"),
        lambda s: bad(tclose_packet(LOCAL, 5, 9, {0: 3}, extra_mask=1 << 8), "FIELD"),
        lambda s: bad(tclose_packet(LOCAL, 5, 9, {0: 3}, slot_junk=1), "FIELD"),
        # destination
        lambda s: bad(data_packet(dst=4, src=5, core=1, epoch=EPOCH, emit_tick=EMIT, seq=s,
                                  events=events(2)), "DEST"),
        lambda s: bad(sack_packet(0, 5, 1, 3), "DEST"),
        # source
        lambda s: bad(data_packet(dst=LOCAL, src=33, core=1, epoch=EPOCH, emit_tick=EMIT,
                                  seq=s, events=events(2)), "SOURCE"),
        lambda s: bad(data_packet(dst=LOCAL, src=7, core=1, epoch=EPOCH, emit_tick=EMIT,
                                  seq=s, events=events(2)), "SOURCE"),
        lambda s: bad(sack_packet(LOCAL, 6, 1, 3), "SOURCE"),
        lambda s: bad(tclose_packet(LOCAL, 7, 9, {0: 3}), "SOURCE"),
        lambda s: bad(ctrl_packet(PKT_TC_ACK, LOCAL, 6), "SOURCE"),
        # stream-skip and resync
        lambda s: bad(skip_packet(LOCAL, 5, 8, 3), "FIELD"),
        lambda s: bad(ctrl_packet(PKT_SKIP, LOCAL, 5, body=pack([(1, 21), (1, 38)])), "FIELD"),
        lambda s: bad(ctrl_packet(PKT_RS_REQ, LOCAL, 6, body=1 << 13), "FIELD"),
        lambda s: bad(skip_packet(LOCAL, 7, 1, 3), "SOURCE"),
        lambda s: bad(skip_packet(LOCAL, 6, 1, 3, ack=True), "SOURCE"),
        lambda s: bad(rs_packet(PKT_RS_CONF, LOCAL, 9, 1, 1, 0), "SOURCE"),
        lambda s: bad(skip_packet(LOCAL, 5, 1, 3, payload=[1]), "LENGTH"),
    ]
    return cases


@cocotb.test()
async def parser_every_cause(dut):
    """Every cause drops the packet whole: only its counter and the log see it."""
    bench = Bench(dut, random.Random(11), CFG)
    bench.cur_tick = 0x1234
    await bench.start()
    cases = bad_packets()
    causes = {}
    seq = 0
    sentinel_ack = 100
    for round_index in range(2):
        for make in cases:
            pkt = make(seq)
            causes[pkt.cause] = causes.get(pkt.cause, 0) + 1
            bench.send(pkt)
            # the same sequence again, good this time: a context changed by the bad one
            # would call it a duplicate
            sentinel_ack += 1
            bench.send(data_packet(dst=LOCAL, src=5, core=1, epoch=EPOCH, emit_tick=EMIT,
                                   seq=seq, events=events(1 + seq % 14, seq),
                                   ack=(3, sentinel_ack)))
            bench.send(sack_packet(LOCAL, 5, 2, seq, bitmap=seq * 3, epoch=EPOCH))
            seq += 1
        await bench.drain(limit=6000)
        bench.idle_rate = 0.3
        bench.ev_ready_rate = 0.7
    assert bench.counts["parser_err"] == 2 * len(cases)
    assert set(causes) == {"CRC", "LENGTH", "TYPE", "FIELD", "DEST", "SOURCE"}
    assert bench.counts["pkt_rcvd"] == 2 * 2 * len(cases)
    assert bench.counts["accepted"] == 2 * len(cases)
    assert bench.counts["flits"] == sum(bench.counts["sent_flits"])
    assert bench.ctx(5, 1).expected == seq
    assert bench.credits_home(), f"credits {bench.credits} {bench.new_credits}"
    dut._log.info("causes %s, counts %s", causes, bench.counts)


@cocotb.test()
async def parser_vc_interleave_min_credits(dut):
    """Data and control flits interleave while the sender runs with no credit to spare."""
    rng = random.Random(12)
    bench = Bench(dut, rng, CFG)
    await bench.start()
    bench.ev_ready_rate = 0.4
    bench.ack_ready_rate = 0.5
    for seq in range(60):
        src = PEERS[seq % 2]
        bench.send(data_packet(dst=LOCAL, src=src, core=seq % 3, epoch=EPOCH, emit_tick=EMIT,
                               seq=seq // 6, events=events(1 + seq % 14),
                               ack=(seq % 4, seq)))
        bench.send(sack_packet(LOCAL, SUBS[seq % 2], seq % 8, seq, nak=seq % 3 == 0,
                               epoch=EPOCH))
    low = 0
    while not bench.idle():
        await bench.step()
        if bench.credits[0] == 0 or bench.credits[1] == 0:
            low += 1
    await bench.drain()
    assert low > 100, low
    assert bench.credits_home()
    assert bench.counts["sent_flits"][1] >= 60
    dut._log.info("cycles at zero credit %d, counts %s", low, bench.counts)
