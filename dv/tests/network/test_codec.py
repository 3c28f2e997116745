import zlib

from dv.model.codec import (
    TYPE_SACK,
    TYPE_TCLOSE,
    VC_CTRL,
    VC_DATA,
    decode,
    encode_ctrl,
    encode_data,
    encode_tclose,
    event_fields,
    make_event,
    with_source,
)
from dv.model.refmodel import (
    RX_ACCEPT,
    RX_DUPLICATE,
    RX_EPOCH,
    RX_WINDOW,
    InstanceModel,
    PeerCloseTracker,
    PoliceConfig,
    ReceiveContext,
    SendStream,
    Sizes,
)


def test_event_layout():
    event = make_event(chip=0xA, core=0x55, neuron=0x1234, tick=0xBEEF, payload=0x9C, flags=0x7ABC)
    assert event >> 60 == 0xA
    assert (event >> 53) & 0x7F == 0x55
    assert (event >> 39) & 0x3FFF == 0x1234
    assert (event >> 23) & 0xFFFF == 0xBEEF
    assert (event >> 15) & 0xFF == 0x9C
    assert event & 0x7FFF == 0x7ABC
    moved = with_source(event, 3, 0x21)
    assert event_fields(moved) == dict(event_fields(event), chip=3, core=0x21)


def test_data_header_layout_and_crc():
    events = [make_event(neuron=k, tick=12, flags=k) for k in range(3)]
    flits = encode_data(dst=9, src=4, epoch=5, core=17, seq=0xFFFF, emit_tick=11,
                        events=events, ack=(3, 0x1234))
    head = flits[0]
    assert head & 0xF == 1
    assert (head >> 4) & 0x3F == 9
    assert (head >> 10) & 0x3F == 4
    assert (head >> 16) & 0xF == 5
    assert (head >> 20) & 0x1F == 17
    assert (head >> 25) & 0xFFFF == 0xFFFF
    assert (head >> 41) & 0x7 == 2
    assert (head >> 44) & 0xF == 3
    assert (head >> 48) & 0xFFFF == 11
    assert (head >> 64) & 1 == 1
    assert (head >> 65) & 0x1F == 3
    assert (head >> 70) & 0xFFFF == 0x1234
    assert (head >> 86) & 0x3FF == 0
    assert flits[2] >> 64 == 0
    payload = b"".join(f.to_bytes(16, "little") for f in flits[1:])
    assert head >> 96 == zlib.crc32(payload + head.to_bytes(16, "little")[:12])
    pkt = decode(flits, VC_DATA)
    assert not pkt.errors and pkt.events == events


def test_decode_finds_faults():
    events = [make_event(tick=12)]
    flits = encode_data(9, 4, 0, 0, 0, 11, events)
    assert "crc" in decode([flits[0] ^ (1 << 100), flits[1]], VC_DATA).errors
    assert decode(flits, VC_CTRL).errors
    assert decode(flits[:1], VC_DATA).errors
    late = encode_data(9, 4, 0, 0, 0, 11, [make_event(tick=11)])
    assert decode(late, VC_DATA).errors


def test_control_layout():
    flits = encode_ctrl(TYPE_SACK, 9, 4, 2, tc_ack=0x8001, core=7, seq=0xABCD, bitmap=0x80000001)
    head = flits[0]
    assert (head >> 20) & 1 == 1 and (head >> 21) & 0xFFFF == 0x8001
    assert (head >> 37) & 0x1F == 7
    assert (head >> 42) & 0xFFFF == 0xABCD
    assert (head >> 58) & 0xFFFFFFFF == 0x80000001
    assert head & (0x3F << 90) == 0
    assert head >> 96 == zlib.crc32(head.to_bytes(16, "little")[:12])
    pkt = decode(flits, VC_CTRL)
    assert not pkt.errors and pkt.body == dict(core=7, seq=0xABCD, bitmap=0x80000001)


def test_tclose_payload():
    seqs = {c: 100 + c for c in (0, 3, 8, 9, 10, 11, 12, 13, 14, 31)}
    flits = encode_tclose(9, 4, 0, 777, seqs)
    assert len(flits) == 3
    pkt = decode(flits, VC_CTRL)
    assert not pkt.errors
    assert pkt.ptype == TYPE_TCLOSE and pkt.body["tick"] == 777 and pkt.body["nflits"] == 2
    assert pkt.next_seqs == seqs
    assert flits[1] & 0xFFFF == 100 and (flits[1] >> 16) & 0xFFFF == 103
    assert flits[2] & 0xFFFF == 114 and (flits[2] >> 16) & 0xFFFF == 131
    assert flits[2] >> 32 == 0
    assert not decode(encode_tclose(9, 4, 0, 5, {}), VC_CTRL).errors


def test_cumulative_ack_taken_only_inside_u_n():
    st = SendStream()
    for _ in range(5):
        st.close()
    assert not st.cumulative(0)
    assert not st.cumulative(6)
    assert st.cumulative(3) and st.oldest == 3
    st.selective(3, 0b1)
    assert st.oldest == 3
    assert st.cumulative(4) and st.oldest == 5
    st = SendStream()
    st.next_seq = st.oldest = 0xFFFE
    for _ in range(4):
        st.close()
    assert st.cumulative(1) and st.oldest == 1


def test_receive_context_classes():
    ctx = ReceiveContext()
    assert ctx.classify(0, 1, 0) == RX_EPOCH
    assert ctx.classify(32, 0, 0) == RX_WINDOW
    assert ctx.classify(31, 0, 0) == RX_ACCEPT
    ctx.accept(2)
    assert ctx.classify(2, 0, 0) == RX_DUPLICATE
    ctx.accept(0)
    ctx.accept(1)
    assert ctx.expected == 3 and ctx.bitmap == 0
    assert ctx.classify(0xFFFF, 0, 0) == RX_DUPLICATE
    ctx.expected = 0xFFF0
    assert ctx.classify(0x000E, 0, 0) == RX_ACCEPT
    assert ctx.classify(0x0010, 0, 0) == RX_WINDOW


def test_newer_tick_close_only():
    peer = PeerCloseTracker()
    ctx = {0: ReceiveContext()}
    assert peer.apply(10, {0: 2})
    assert not peer.closed(10, ctx)
    ctx[0].accept(0)
    ctx[0].accept(1)
    assert peer.closed(10, ctx) and peer.closed(9, ctx) and not peer.closed(11, ctx)
    assert not peer.apply(9, {0: 7})
    assert peer.required[0] == 2
    assert peer.closed(10, ctx, refused_after={})
    assert peer.apply(11, {0: 3})
    assert not peer.closed(11, ctx)
    assert peer.closed(11, ctx, refused_after={0: 12})


def test_ingress_order_and_copies():
    model = InstanceModel(Sizes.build(True), local_ep=9)
    model.sub_mask = (1 << 4) | (1 << 9)
    model.set_entry(2, 1, (1 << 9) | (1 << 4) | (1 << 20))
    model.tick(100)
    event = make_event(chip=15, core=99, neuron=(1 << 7) | 5, tick=101)
    assert model.offer(2, event, 10).drop == "disabled"
    model.enable = True
    assert model.offer(2, make_event(tick=100), 11).drop == "tick range"
    assert model.offer(2, make_event(tick=164), 11).drop == "tick range"
    result = model.offer(2, event, 12)
    assert result.drop is None
    assert [ep for ep, _ in result.copies] == [4, 9]
    assert event_fields(result.event)["chip"] == 2
    assert event_fields(result.event)["core"] == (1 << 5) | 2
    assert model.offer(3, event, 13).empty_map


def test_policer_peak_and_burst():
    model = InstanceModel(Sizes.build(True), local_ep=0)
    model.enable = True
    model.tick(0)
    model.set_police(0, PoliceConfig(enable=True, peak_depth=1, burst=3,
                                     peak_rate=1 << 15, sustained_rate=1 << 12))
    drops = [model.offer(0, make_event(tick=1), cycle).drop for cycle in range(0, 12, 1)]
    passed = [d is None for d in drops]
    assert passed[0] and not passed[1] and passed[2]
    assert sum(passed) == 3
