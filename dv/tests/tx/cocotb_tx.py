import cocotb

from tx_tb import Bench

ONE_FLIT = ("PKT_SACK", "PKT_NAK", "PKT_RNR", "PKT_TC_ACK", "PKT_SKIP", "PKT_SKIP_ACK", "PKT_RS_REQ",
            "PKT_RS_ACK", "PKT_RS_CONF")


def stream_of(bench, core, ep):
    return core << bench.ep_w | ep


async def drain(bench, limit=3000, quiet=60):
    """Run until nothing is queued in the models and the link has been quiet a while."""
    still = 0
    for _ in range(limit):
        await bench.cycle()
        busy = (bench.new_pending or bench.retx_pending or bench.info_q or bench.flit_q
                or bench.ctrl_pending or bench.skip_pending or bench.rs_pending
                or bench.chg_events or bench.link_open is not None
                or int(bench.dut.link_tx_valid_o.value))
        still = 0 if busy else still + 1
        if still == quiet:
            return
    bench.error("traffic did not drain")


def random_latencies(bench):
    """Random latencies of the slot reads and a busy link, as the send side and router give."""
    bench.info_lat = (1, 4)
    bench.flit_lat = (1, 6)
    bench.req_ready_prob = 0.7
    bench.flit_gap_prob = 0.1
    bench.credit_delay = (3, 30)


@cocotb.test()
async def framer_fields(dut):
    """Every header field and CRC, pair epochs, dead and uncorrectable slots, random latencies."""
    bench = Bench(dut, seed=11)
    bench.pair_epoch = [bench.rng.randrange(16) for _ in range(bench.num_ep)]
    random_latencies(bench)
    await bench.start()
    rng = bench.rng
    dead, ecc = [], []
    for slot in range(200):
        kind = rng.random()
        live, bad = (0, 0) if kind < 0.08 else (1, 1) if kind < 0.14 else (1, 0)
        pkt = bench.add_packet(slot, "retx" if rng.random() < 0.3 else "new", live=live, ecc=bad)
        if not live:
            dead.append(slot)
        elif bad:
            ecc.append((slot, pkt.stream))
    for cycle in range(2500):
        if cycle % 37 == 0:
            bench.set_pb(rng.randrange(bench.num_ep), rng.randint(0, 1), rng.randrange(32),
                         rng.getrandbits(16))
        await bench.cycle()
    await drain(bench)
    sent = {bench.slot_of(p["flits"][0]) for p in bench.packets if p["vc"] == 0}
    assert not sent & set(dead), "a dead slot was sent"
    assert not sent & {s for s, _ in ecc}, "a slot with an ECC error was sent"
    assert len(sent) == 200 - len(dead) - len(ecc), f"{len(sent)} packets sent"
    # discarded slots take no credits, so every credit is back once the link is quiet
    await bench.run(60)
    assert int(dut.vc0_credits_o.value) == 32 and int(dut.vc1_credits_o.value) == 16
    assert bench.stat_counts.get("flit_sent_o") == bench.flit_cycles
    assert bench.pb_reports >= 10, f"{bench.pb_reports} piggybacked acknowledgments reported"
    bench.check()


@cocotb.test()
async def back_to_back(dut):
    """Link utilization with data waiting and credits plentiful, and the header latencies."""
    bench = Bench(dut, seed=12)
    bench.info_lat = (2, 2)
    bench.flit_lat = (3, 3)
    bench.credit_delay = (4, 4)
    await bench.start()
    await bench.run(40)

    # idle link: a retransmission from its push to its header
    bench.add_packet(250, "retx", nflits=3)
    await drain(bench)
    push = [t for t, kind, slot in bench.push_log if slot == 250][0]
    start = [t for t, kind, flit in bench.starts if kind == "retx"][0]
    retx_latency = start - push

    # saturated link, small and large packets
    first = len(bench.packets)
    for slot in range(150):
        bench.add_packet(slot, "new", nflits=1 if slot < 50 else None)
    await drain(bench)
    window = bench.packets[first:]
    span = window[-1]["start"] + len(window[-1]["flits"]) - window[0]["start"]
    flits = sum(len(p["flits"]) for p in window)
    info_latency = min(p["start"] - bench.info_cycle[bench.slot_of(p["flits"][0])] for p in window)
    dut._log.info(f"utilization {flits}/{span} flits per cycle, rd_info to header {info_latency},"
                  f" retxq push to header on an idle link {retx_latency}")
    assert flits == span, f"{flits} flits in {span} cycles"
    bench.check()


@cocotb.test()
async def three_in_four(dut):
    """Retransmissions first, but every fourth start is new data while new data waits."""
    bench = Bench(dut, seed=13)
    bench.init_done = 0
    await bench.start()
    for slot in range(60):
        bench.add_packet(slot, "retx", nflits=bench.rng.randint(1, 3))
    for slot in range(60, 100):
        bench.add_packet(slot, "new", nflits=bench.rng.randint(1, 3))
    await bench.run(120)
    assert not bench.packets, "sent before init_done"
    bench.init_done = 1
    await drain(bench)
    kinds = [kind for _, kind, _ in bench.starts if kind in ("new", "retx")]
    head = kinds[:80]
    assert head == ["retx", "retx", "retx", "new"] * 20, " ".join(k[0] for k in kinds)
    assert kinds[80:] == ["new"] * 20
    bench.check()


@cocotb.test()
async def credit_minimum(dut):
    """Whole-packet credit checks with VC0 at 8 and VC1 at 5 credits."""
    bench = Bench(dut, seed=14)
    bench.credits_init = (8, 5)
    bench.credit_delay = (5, 40)
    bench.info_lat = (1, 3)
    bench.flit_lat = (1, 4)
    bench.cfg["sub_mask"] = 0b1111 << 8
    bench.cfg["tc_resend"] = 0
    await bench.start()
    rng = bench.rng
    for slot in range(120):
        bench.add_packet(slot, "retx" if slot % 5 == 0 else "new", nflits=rng.choice([1, 4, 7]))
    for c in range(32):
        for e in range(8, 12):
            bench.close_packet(c, e)
    bench.mark(1)
    for i in range(40):
        bench.ctrl_item("PKT_SACK", rng.randrange(bench.num_ep), seq=i)
    await drain(bench, limit=6000)
    await bench.run(200)
    tcloses = [t for t in bench.tclose_log if t[2] == 1]
    assert len(tcloses) == 4 and all(len(t[4]) == 32 for t in tcloses), tcloses
    assert len([p for p in bench.packets if p["vc"] == 0]) == 120
    bench.check()


@cocotb.test()
async def ctrl_priority(dut):
    """Control ahead of data, one control packet ahead of a waiting retransmission."""
    bench = Bench(dut, seed=15)
    bench.cfg["sub_mask"] = (1 << 40) - 1
    bench.cfg["tc_resend"] = 0
    await bench.start()
    rng = bench.rng

    # control at the next packet boundary of a saturated data stream
    for slot in range(60):
        bench.add_packet(slot, "new", nflits=7)
    for i in range(12):
        await bench.run(25)
        bench.ctrl_item("PKT_NAK", 3, seq=i)
    await drain(bench)
    data_starts = [t for t, kind, _ in bench.starts if kind == "new"]
    for t, item in bench.ctrl_log:
        start = [s for s, name, d, h in bench.ctrl_sent_log if h["body"] >> 5 & 0xFFFF ==
                 item["seq"] and name == "PKT_NAK"][0]
        late = [s for s in data_starts if t + 3 <= s < start]
        assert not late, f"data started at {late} while a NAK from {t} waited until {start}"

    # retransmissions among control and tick-close traffic
    slot = 100
    retx = []
    for round_ in range(14):
        for _ in range(8):
            bench.add_packet(slot, "new", nflits=rng.choice([1, 7]))
            slot += 1
        for _ in range(30):
            bench.ctrl_item("PKT_SACK", rng.randrange(64), seq=rng.getrandbits(16))
        for _ in range(5):
            bench.ctrl_item("PKT_SKIP_ACK", rng.randrange(64), seq=rng.getrandbits(16))
            bench.skip_req(rng.randrange(bench.num_cores), rng.randrange(64), rng.getrandbits(16))
            bench.rs_msg(rng.choice(["PKT_RS_REQ", "PKT_RS_ACK", "PKT_RS_CONF"]), rng.randrange(64),
                         rng.getrandbits(8), rng.randrange(16), rng.randint(0, 1))
        for c in range(8):
            bench.close_packet(rng.randrange(32), rng.randrange(40))
        bench.mark(round_ + 1)
        await bench.run(rng.randint(10, 30))
        bench.add_packet(slot, "retx", nflits=rng.choice([1, 7]))
        retx.append(slot)
        slot += 1
        await bench.run(40)
    await drain(bench, limit=8000)
    starts = bench.starts
    previous = 0
    worst = 0
    for s in retx:
        push = bench.slot_push[s]
        start = [t for t, kind, flit in starts if kind == "retx" and t > push][0]
        opened = max(push + 2, previous + 1)
        ahead = [kind for t, kind, _ in starts if opened <= t < start]
        ctrl = [k for k in ahead if k in ONE_FLIT]
        assert len(ctrl) <= 1, f"retransmission at {start} waited behind {ahead}"
        assert "PKT_TCLOSE" not in ahead, f"tick-close passed a retransmission: {ahead}"
        worst = max(worst, start - push)
        previous = start
    dut._log.info(f"retxq push to header, worst {worst} cycles among control traffic")
    assert worst <= 22, f"retransmission waited {worst} cycles"
    bench.check()


@cocotb.test()
async def ctrl_without_vc0_credits(dut):
    """A data stall on VC0 holds back neither control packets nor tick-closes."""
    bench = Bench(dut, seed=16)
    bench.credits_init = (0, 16)
    bench.cfg["sub_mask"] = 1 << 6
    await bench.start()
    bench.add_packet(1, "retx", nflits=2)
    bench.add_packet(2, "new", nflits=2)
    for i in range(10):
        bench.ctrl_item("PKT_RNR", i, pause=i)
    for c in range(3):
        bench.close_packet(c, 6)
    bench.mark(5)
    await bench.run(100)
    assert len(bench.ctrl_sent_log) == 10
    assert [t[2] for t in bench.tclose_log] == [5], bench.tclose_log
    assert not [p for p in bench.packets if p["vc"] == 0]
    bench.check()


@cocotb.test()
async def ctrl_formats(dut):
    """SACK, NAK, RNR and TC_ACK fields, tc_ack fields and tc_ack_clear."""
    bench = Bench(dut, seed=17)
    await bench.start()
    rng = bench.rng
    for i in range(60):
        ptype = rng.choice(["PKT_SACK", "PKT_NAK", "PKT_RNR"])
        bench.ctrl_item(ptype, rng.randrange(64), core=rng.randrange(32),
                        seq=rng.getrandbits(16), bitmap=rng.getrandbits(32),
                        pause=rng.getrandbits(16), release_tick=rng.getrandbits(16))
        if i % 3 == 0:
            bench.set_newest(rng.randrange(64), rng.getrandbits(16), due=rng.random() < 0.5)
        await bench.run(rng.randint(0, 4))
    await drain(bench)
    sent = [(name, d, h) for _, name, d, h in bench.ctrl_sent_log if name != "PKT_TC_ACK"]
    assert len(sent) == len(bench.ctrl_log) == 60
    for (name, dst, h), (_, item) in zip(sent, bench.ctrl_log):
        assert bench.ptype[name] == item["ptype"] and dst == item["peer"]
        if name == "PKT_RNR":
            body = bench.pkg.unpack("thr_rnr_body_t", h["body"])
            want = dict(reserved=0, pause=item["pause"])
            if "release_tick" in body:
                want["release_tick"] = item["release_tick"]
            assert body == want, body
        else:
            body = bench.pkg.unpack("thr_ack_body_t", h["body"])
            assert body == dict(reserved=0, bitmap=item["bitmap"], seq=item["seq"],
                                core=item["core"]), body
    assert not any(bench.due), "an acknowledgment due was never sent"

    # TC_ACK alone, and none where a SACK to the same peer carries it
    bench.ctrl_sent_log.clear()
    for e in (4, 9, 33):
        bench.set_newest(e, 100 + e)
    bench.set_newest(20, 7)
    bench.ctrl_item("PKT_SACK", 20, seq=1)
    await bench.run(30)
    by_peer = {}
    for _, name, d, h in bench.ctrl_sent_log:
        by_peer.setdefault(d, []).append(name)
        if name == "PKT_TC_ACK":
            assert h["body"] == 0 and h["tc_ack_valid"] == 1 and h["tc_ack_tick"] == 100 + d
    assert by_peer == {4: ["PKT_TC_ACK"], 9: ["PKT_TC_ACK"], 33: ["PKT_TC_ACK"], 20: ["PKT_SACK"]}, \
        by_peer
    assert not any(bench.due)
    assert bench.stat_counts.get("sack_sent_o", 0) == sum(1 for _, i in bench.ctrl_log
                                                          if i["ptype"] == bench.ptype["PKT_SACK"])

    # a tick-close being built for the peer carries the acknowledgment instead
    bench.ctrl_sent_log.clear()
    bench.cfg["sub_mask"] = 1 << 12
    bench.cfg_dirty = True
    for c in range(32):
        bench.close_packet(c, 12)
    bench.mark(50)
    await bench.run(40)
    bench.set_newest(12, 900)
    await bench.run(60)
    assert not bench.ctrl_sent_log, bench.ctrl_sent_log
    tclose = [t for t in bench.tclose_log if t[1] == 12]
    assert len(tclose) == 1 and not bench.due[12]
    bench.check()


@cocotb.test()
async def tclose_masks(dut):
    """Tick-closes over several ticks with acknowledgments lost, reordered and late."""
    bench = Bench(dut, seed=18)
    peers = [2, 17, 40, 63]
    bench.cfg["sub_mask"] = sum(1 << e for e in peers)
    bench.cfg["tc_resend"] = 150
    bench.ack_drop = 0.3
    bench.tclose_drop = 0.2
    bench.peer_delay = (3, 250)
    bench.seq_ready_prob = 0.6
    bench.seq_lat = (1, 5)
    await bench.start()
    rng = bench.rng
    for slot in range(60):
        bench.add_packet(slot, "new")
    for tick in range(1, 13):
        for _ in range(rng.randint(0, 40)):
            bench.close_packet(rng.randrange(32), rng.choice(peers))
        bench.mark(tick)
        await bench.run(rng.randint(60, 200))
    bench.ack_drop = 0.0
    bench.tclose_drop = 0.0
    await bench.run(2000)
    assert all(bench.peer_newest.get(e) == 12 for e in peers), bench.peer_newest
    reads = len(bench.seq_reads)

    # nothing changed since the acknowledged tick-close, so nothing is read
    await bench.run(300)
    bench.mark(13)
    await bench.run(300)
    last = [t for t in bench.tclose_log if t[2] == 13]
    assert sorted({t[1] for t in last}) == peers and all(t[3] == 0 for t in last), last
    assert len(bench.seq_reads) == reads
    assert bench.applied, "no tick-close was applied"
    bench.check()


@cocotb.test()
async def tclose_silent_peer(dut):
    """A peer that never acknowledges, as while its pair is down or it is reset, gets a rebuild
    every resend period listing every changed core, and every other peer still gets the
    tick-close of each tick before the next tick ends."""
    bench = Bench(dut, seed=24)
    silent, others = 50, [3, 21]
    peers = others + [silent]
    bench.cfg["sub_mask"] = sum(1 << e for e in peers)
    bench.cfg["tc_resend"] = 100
    bench.silent = {silent}
    bench.peer_delay = (20, 60)
    period = 150
    await bench.start()
    rng = bench.rng
    marks = {}
    for tick in range(1, 25):
        for _ in range(rng.randint(4, 40)):
            bench.close_packet(rng.randrange(32), rng.choice(peers))
        bench.mark(tick)
        marks[tick] = bench.now
        await bench.run(period)
    await bench.run(400)

    late, worst = [], 0
    for tick, start in marks.items():
        for e in others:
            first = min((t for t, d, k, _, _ in bench.tclose_log if d == e and k == tick), default=None)
            if first is None or first - start >= period:
                late.append((tick, e, None if first is None else first - start))
            else:
                worst = max(worst, first - start)
    dut._log.info(f"mark to first tick-close of an answering peer, worst {worst} cycles")
    assert not late, f"tick-closes missing or later than one tick: {late}"
    assert all(bench.peer_newest.get(e) == 24 for e in others), bench.peer_newest
    to_silent = [t for t in bench.tclose_log if t[1] == silent]
    last_copies = [t for t in to_silent if t[2] == 24]
    assert len(to_silent) > len(marks) and len(last_copies) >= 3, \
        f"{len(to_silent)} tick-closes to the silent peer, {len(last_copies)} of the last tick"
    listed = {c for c in range(32) if to_silent[-1][3] >> c & 1}
    changed = {c for c, e in bench.seq if e == silent and bench.seq[(c, e)]}
    assert listed == changed, (sorted(listed), sorted(changed))
    bench.check()


@cocotb.test()
async def tclose_rebuild_cut_off_sub_mask(dut):
    """A rebuild for a peer that leaves sub_mask while it reads is cut after one more read and
    dropped unsent, the peer gets no tick-close after that, and the others still get theirs."""
    bench = Bench(dut, seed=25)
    silent, others = 50, [3, 21]
    bench.cfg["sub_mask"] = sum(1 << e for e in others + [silent])
    bench.cfg["tc_resend"] = 100
    bench.silent = {silent}
    bench.peer_delay = (20, 60)
    await bench.start()
    for c in range(32):
        bench.close_packet(c, silent)
    bench.close_packet(0, others[0])
    bench.mark(1)

    async def until(cond, limit):
        for _ in range(limit):
            if cond():
                return True
            await bench.run(1)
        return cond()

    # the first tick-close to the silent peer leaves, then its rebuild starts reading
    assert await until(lambda: any(t[1] == silent for t in bench.tclose_log), 400)
    sent = max(t[0] for t in bench.tclose_log if t[1] == silent)
    assert await until(lambda: any(r[0] > sent and r[2] == silent for r in bench.seq_reads), 400)
    bench.cfg["sub_mask"] = sum(1 << e for e in others)
    bench.cfg_dirty = True
    cut = bench.now
    await bench.run(200)
    late_reads = [r for r in bench.seq_reads if r[0] > cut and r[2] == silent]
    assert len(late_reads) <= 2, late_reads
    assert not [t for t in bench.tclose_log if t[0] > cut and t[1] == silent]

    # later ticks go to the others only, and the silent peer gets no resend
    for tick in (2, 3):
        bench.close_packet(tick, others[1])
        bench.mark(tick)
        await bench.run(300)
    assert not [t for t in bench.tclose_log if t[0] > cut and t[1] == silent]
    assert all(bench.peer_newest.get(e) == 3 for e in others), bench.peer_newest
    bench.check()


@cocotb.test()
async def tclose_hazard(dut):
    """A core changed between a build and its rebuild is listed in the next tick."""
    bench = Bench(dut, seed=19)
    e = 7
    bench.cfg["sub_mask"] = 1 << e
    bench.cfg["tc_resend"] = 80
    await bench.start()

    # the acknowledgment of tick 10 arrives late, after the rebuild
    bench.peer_delay = (5, 5)
    bench.ack_delay = (250, 250)
    bench.close_packet(1, e)
    bench.mark(10)
    await bench.run(20)
    first = [t for t in bench.tclose_log if t[2] == 10]
    assert len(first) == 1 and first[0][3] == 1 << 1, first
    bench.close_packet(2, e)
    await bench.run(150)
    rebuilt = [t for t in bench.tclose_log if t[2] == 10]
    assert len(rebuilt) >= 2 and rebuilt[1][3] == 0b110, rebuilt
    gap = rebuilt[1][0] - rebuilt[0][0]
    assert 80 <= gap <= 110, f"resent after {gap} cycles"
    await bench.run(150)
    bench.ack_delay = None
    # an acknowledgment of an older tick changes nothing
    bench.ack_q.append((e, 9))
    bench.mark(11)
    await bench.run(40)
    nxt = [t for t in bench.tclose_log if t[2] == 11]
    assert nxt and nxt[0][3] == 0b100, nxt
    assert nxt[0][4][2] == 1

    # the first copy lost, the rebuild delivered
    bench.close_packet(3, e)
    bench.tclose_drop = 1.0
    bench.mark(12)
    await bench.run(20)
    bench.close_packet(4, e)
    bench.tclose_drop = 0.0
    await bench.run(200)
    bench.mark(13)
    await bench.run(60)
    nxt = [t for t in bench.tclose_log if t[2] == 13]
    assert nxt and nxt[0][3] & (1 << 4), nxt

    # no acknowledgments at all: resent every tc_resend cycles
    bench.ack_drop = 1.0
    bench.close_packet(5, e)
    bench.mark(14)
    await bench.run(600)
    times = [t[0] for t in bench.tclose_log if t[2] == 14]
    gaps = [b - a for a, b in zip(times, times[1:])]
    assert len(gaps) >= 5 and all(80 <= g <= 110 for g in gaps), gaps
    bench.check()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with packets on the link, then traffic from the first cycle after it."""
    bench = Bench(dut, seed=20)
    bench.cfg["sub_mask"] = 0b11
    bench.credit_delay = (3, 20)
    await bench.start()
    rng = bench.rng
    for slot in range(40):
        bench.add_packet(slot, rng.choice(["new", "retx"]))
    for i in range(10):
        bench.ctrl_item("PKT_SACK", i)
    for c in range(20):
        bench.close_packet(c, 1)
    bench.mark(3)
    await bench.run(150)
    assert bench.link_open is not None or bench.packets
    await bench.reset(4)
    assert int(dut.vc0_credits_o.value) == 0 and int(dut.vc1_credits_o.value) == 0

    # first cycle after reset, init sweep still running
    bench.init_done = 0
    for slot in range(100, 130):
        bench.add_packet(slot, rng.choice(["new", "retx"]))
    bench.ctrl_item("PKT_NAK", 5, seq=77)
    bench.close_packet(2, 0)
    bench.mark(4)
    await bench.run(30)
    assert not bench.packets and not int(dut.seq_rd_valid_o.value)
    bench.init_done = 1
    await drain(bench)
    await bench.run(200)
    data = [p for p in bench.packets if p["vc"] == 0]
    assert len(data) == 30
    assert [t[1] for t in bench.tclose_log if t[2] == 4] == [0, 1]
    bench.check()


@cocotb.test()
async def retx_worst_case(dut):
    """Retransmission behind a forced new-data start and a control packet, 8-flit packets."""
    bench = Bench(dut, seed=21)
    await bench.start()
    await bench.run(40)
    for slot in range(30):
        bench.add_packet(slot, "new", nflits=7)
    for slot in range(100, 103):
        bench.add_packet(slot, "retx", nflits=7)
    third = None
    while third is None:
        await bench.cycle()
        third = bench.req_cycle.get(102)
    # the fourth retransmission arrives as the third is read, so a new start is forced first
    bench.add_packet(103, "retx", nflits=7)
    bench.ctrl_item("PKT_SACK", 1)
    await drain(bench)
    push = bench.slot_push[103]
    start = [t for t, kind, flit in bench.starts if bench.slot_of(flit) == 103][0]
    order = [bench.slot_of(f) if k in ("new", "retx") else k for t, k, f in bench.starts
             if push <= t <= start]
    dut._log.info(f"retxq push to header {start - push} cycles, ahead of it: {order}")
    assert start - push <= 22, f"retransmission waited {start - push} cycles"
    bench.check()


@cocotb.test()
async def ctrl_new_types(dut):
    """SKIP, SKIP_ACK and resync packets from their three sources, per-peer epochs."""
    bench = Bench(dut, seed=22)
    bench.pair_epoch = [bench.rng.randrange(16) for _ in range(bench.num_ep)]
    await bench.start()
    rng = bench.rng
    num_ep, cores = bench.num_ep, bench.num_cores
    for i in range(150):
        kind = rng.randrange(4)
        if kind == 0:
            bench.ctrl_item("PKT_SKIP_ACK", rng.randrange(num_ep), core=rng.randrange(cores),
                            seq=rng.getrandbits(16))
        elif kind == 1:
            bench.ctrl_item(rng.choice(["PKT_SACK", "PKT_NAK", "PKT_RNR"]), rng.randrange(num_ep),
                            core=rng.randrange(cores), seq=rng.getrandbits(16),
                            bitmap=rng.getrandbits(32), pause=rng.getrandbits(16))
        elif kind == 2:
            bench.skip_req(rng.randrange(cores), rng.randrange(num_ep), rng.getrandbits(16))
        else:
            bench.rs_msg(rng.choice(["PKT_RS_REQ", "PKT_RS_ACK", "PKT_RS_CONF"]),
                         rng.randrange(num_ep), rng.getrandbits(8), rng.randrange(16),
                         rng.randint(0, 1))
        if i % 4 == 0:
            bench.set_newest(rng.randrange(num_ep), rng.getrandbits(16), due=rng.random() < 0.5)
        if i < 60:
            await bench.run(rng.randint(0, 3))
    await drain(bench)

    sent = [(name, d, h) for _, name, d, h in bench.ctrl_sent_log if name != "PKT_TC_ACK"]
    from_rx = [x for x in sent if x[0] in ("PKT_SACK", "PKT_NAK", "PKT_RNR", "PKT_SKIP_ACK")]
    skips = [x for x in sent if x[0] == "PKT_SKIP"]
    resyncs = [x for x in sent if x[0] in ("PKT_RS_REQ", "PKT_RS_ACK", "PKT_RS_CONF")]
    assert len(from_rx) == len(bench.ctrl_log) and len(skips) == len(bench.skip_log)
    assert len(resyncs) == len(bench.rs_log)
    assert len(sent) == 150

    for (name, dst, h), (_, item) in zip(from_rx, bench.ctrl_log):
        assert bench.ptype[name] == item["ptype"] and dst == item["peer"], (name, item)
        if name == "PKT_SKIP_ACK":
            body = bench.pkg.unpack("thr_skip_body_t", h["body"])
            assert body == dict(reserved=0, seq=item["seq"], core=item["core"]), body
    for (name, dst, h), (_, req) in zip(skips, bench.skip_log):
        core, ep = req["stream"] >> bench.ep_w, req["stream"] & ((1 << bench.ep_w) - 1)
        body = bench.pkg.unpack("thr_skip_body_t", h["body"])
        assert dst == ep and body == dict(reserved=0, seq=req["seq"], core=core), (body, req)
    for (name, dst, h), (_, msg) in zip(resyncs, bench.rs_log):
        body = bench.pkg.unpack("thr_resync_body_t", h["body"])
        assert bench.ptype[name] == msg["ptype"] and dst == msg["peer"]
        assert h["epoch"] == msg["epoch"], (h, msg)
        assert body == dict(reserved=0, kept=msg["kept"], epoch=msg["epoch"],
                            reset_id=msg["reset_id"]), (body, msg)
    assert bench.stat_counts.get("skip_sent_o", 0) == len(skips)
    assert bench.stat_counts.get("ctrl_sent_o", 0) == len(bench.ctrl_sent_log)

    # with all three queues full, the sources take turns
    order = []
    for i in range(12):
        bench.ctrl_item("PKT_SACK", 1, seq=i)
        bench.skip_req(0, 2, i)
        bench.rs_msg("PKT_RS_REQ", 3, i, 0, 0)
    bench.ctrl_sent_log.clear()
    await drain(bench)
    order = [name for _, name, _, _ in bench.ctrl_sent_log if name != "PKT_TC_ACK"]
    turns = [sorted(order[i:i + 3]) for i in range(0, 30, 3)]
    assert turns == [["PKT_RS_REQ", "PKT_SACK", "PKT_SKIP"]] * 10, order
    bench.check()


@cocotb.test()
async def pair_epoch_change(dut):
    """A changed pair epoch reaches data, control and tick-close headers to that peer only."""
    bench = Bench(dut, seed=23)
    peers = [3, 30]
    bench.cfg["sub_mask"] = sum(1 << e for e in peers)
    await bench.start()
    rng = bench.rng
    slot = 0
    for phase in range(4):
        for e in peers:
            bench.set_pair_epoch(e, rng.randrange(16))
        await bench.run(3)
        for _ in range(20):
            bench.add_packet(slot, rng.choice(["new", "retx"]), stream=rng.randrange(bench.num_cores)
                             << bench.ep_w | rng.choice(peers + [9]))
            slot += 1
        for e in peers + [9]:
            bench.ctrl_item("PKT_SACK", e, seq=phase)
            bench.skip_req(1, e, phase)
        for c in range(4):
            bench.close_packet(c, rng.choice(peers))
        bench.mark(phase + 1)
        await drain(bench)
    tcloses = [t for t in bench.tclose_log]
    assert len(tcloses) == 8, tcloses
    assert len([p for p in bench.packets if p["vc"] == 0]) == 80
    bench.check()


def data_slots(bench):
    return [bench.slot_of(p["flits"][0]) for p in bench.packets if p["vc"] == 0]


@cocotb.test()
async def pair_down_queued(dut):
    """Packets in the scheduler's queues when their pair goes down do not leave: those read
    before the send side's restart reaches them are dropped by the framer, the rest are read
    as dead. Another peer's packets and the new run's packets leave as usual."""
    bench = Bench(dut, seed=31)
    bench.credits_init = (0, 16)
    await bench.start()
    peer, other = 3, 9
    old = []
    for slot in range(40):
        ep = peer if slot % 2 == 0 else other
        bench.add_packet(slot, "retx" if slot % 5 == 0 else "new",
                         stream=stream_of(bench, slot % bench.num_cores, ep), seq=slot)
        if ep == peer:
            old.append(slot)
    await bench.run(30)
    assert not bench.packets, "sent without VC0 credits"

    # restart of the pair, then the credits, and the send side's walk 40 cycles later
    epoch = (bench.pair_epoch[peer] + 1) % 16
    bench.set_pair(peer, 0, epoch)
    await bench.run(2)
    bench.credit_init_left[0] = 32
    await bench.run(40)
    bench.free_unread(peer)
    await drain(bench)
    sent = data_slots(bench)
    read_down = [s for s in old if s in bench.info_cycle
                 and bench.pair_at(peer, bench.info_cycle[s])[0] == 0]
    dut._log.info(f"{len(read_down)} packets of the old run read while the pair was down")
    assert read_down, "no packet was read while the pair was down"
    assert not set(sent) & set(old), f"old run sent: {sorted(set(sent) & set(old))}"
    assert sorted(sent) == sorted(set(range(40)) - set(old))

    # the pair is up again and the new run leaves with the new epoch
    bench.set_pair(peer, 1)
    await bench.run(2)
    for slot in range(40, 48):
        bench.add_packet(slot, "new", stream=stream_of(bench, slot - 40, peer), seq=slot)
    await drain(bench)
    assert data_slots(bench)[-8:] == list(range(40, 48))
    await bench.run(60)
    assert int(dut.vc0_credits_o.value) == 32 and int(dut.vc1_credits_o.value) == 16
    bench.check()


@cocotb.test()
async def pair_down_in_framer(dut):
    """A header waiting for credits in the framer, with its payload flits buffered, is dropped
    when its pair goes down, also when the pair is up again before the credits come. The next
    packet leaves whole, and the dropped retransmission holds back no tick-close."""
    bench = Bench(dut, seed=32)
    bench.credits_init = (3, 16)
    peer, other = 3, 9
    bench.cfg["sub_mask"] = 1 << other
    await bench.start()
    bench.add_packet(0, "retx", stream=stream_of(bench, 1, peer), seq=10, nflits=7)
    bench.add_packet(1, "new", stream=stream_of(bench, 2, other), seq=20, nflits=5)
    await bench.run(30)
    assert 0 in bench.info_cycle and not bench.packets

    epoch = (bench.pair_epoch[peer] + 1) % 16
    bench.set_pair(peer, 0, epoch)
    await bench.run(1)
    bench.set_pair(peer, 1)
    await bench.run(3)
    bench.credit_init_left[0] = 29
    bench.close_packet(4, other)
    bench.mark(1)
    await drain(bench)
    assert data_slots(bench) == [1], data_slots(bench)
    assert len(bench.tclose_log) == 1, bench.tclose_log

    # the same while the link is busy with the packet before it
    bench.add_packet(2, "new", stream=stream_of(bench, 3, other), seq=21, nflits=7)
    bench.add_packet(3, "new", stream=stream_of(bench, 4, peer), seq=11, nflits=6)
    bench.add_packet(4, "new", stream=stream_of(bench, 5, other), seq=22, nflits=3)
    pushed = bench.now
    assert await bench.run(200, until=lambda: 3 in bench.info_cycle)
    bench.set_pair(peer, 0, (epoch + 1) % 16)
    await drain(bench)
    assert data_slots(bench)[1:] == [2, 4], (pushed, data_slots(bench))
    await bench.run(60)
    assert int(dut.vc0_credits_o.value) == 32 and int(dut.vc1_credits_o.value) == 16
    bench.check()


@cocotb.test()
async def pair_down_random(dut):
    """Pairs of three peers go down and up at random under random traffic and latencies.
    Every data packet leaves with its pair up on one epoch from its read to its grant, and
    every packet whose pair did not change after it was queued is sent."""
    bench = Bench(dut, seed=33)
    random_latencies(bench)
    await bench.start()
    rng = bench.rng
    peers = [3, 9, 30]
    changed = {e: -1 for e in peers}
    queued = {}
    slot = 0
    for cycle in range(3000):
        if slot < 256 and rng.random() < 0.25:
            e = rng.choice(peers)
            bench.add_packet(slot, rng.choice(["new", "new", "retx"]),
                             stream=stream_of(bench, rng.randrange(bench.num_cores), e), seq=slot)
            queued[slot] = (e, bench.now)
            slot += 1
        if rng.random() < 0.01:
            e = rng.choice(peers)
            if bench.pair_up[e]:
                bench.set_pair(e, 0, (bench.pair_epoch[e] + 1) % 16)
            else:
                bench.set_pair(e, 1)
            changed[e] = bench.now
        await bench.cycle()
    for e in peers:
        if not bench.pair_up[e]:
            bench.set_pair(e, 1)
            changed[e] = bench.now
    await drain(bench)
    sent = set(data_slots(bench))
    steady = {s for s, (e, t) in queued.items() if changed[e] < t}
    missing = steady - sent
    assert not missing, f"not sent although their pair did not change: {sorted(missing)}"
    dut._log.info(f"{len(sent)} of {len(queued)} packets sent, {len(steady)} with a steady pair")
    await bench.run(60)
    assert int(dut.vc0_credits_o.value) == 32 and int(dut.vc1_credits_o.value) == 16
    bench.check()


@cocotb.test()
async def tclose_restart_mid_build(dut):
    """A pair restarted while the tick-close to it reads its sequences drops that build, because
    its sequences are the old run's. The tick-close that reaches the peer in the new run is built
    from reads made after the restart."""
    bench = Bench(dut, seed=26)
    peer, other = 12, 5
    bench.cfg["sub_mask"] = (1 << peer) | (1 << other)
    bench.cfg["tc_resend"] = 150
    bench.seq_ready_prob = 0.2
    bench.seq_lat = (4, 8)
    await bench.start()
    for c in range(bench.num_cores):
        bench.close_packet(c, peer)
    bench.close_packet(0, other)
    bench.mark(1)
    for _ in range(400):
        if any(r[2] == peer for r in bench.seq_reads):
            break
        await bench.run(1)
    assert any(r[2] == peer for r in bench.seq_reads)
    bench.set_pair_epoch(peer, (bench.pair_epoch[peer] + 1) % 16)
    changed = bench.now
    await bench.run(1500)

    sent = [t for t in bench.tclose_log if t[1] == peer and t[0] > changed]
    assert sent, "no tick-close to the restarted peer"
    first = min(t[0] for t in sent)
    reads = [r for r in bench.seq_reads if r[2] == peer and changed < r[0] < first]
    assert len({r[1] for r in reads}) == bench.num_cores, (len(reads), first - changed)
    assert any(t[1] == other for t in bench.tclose_log)
    bench.check()


@cocotb.test()
async def tclose_close_after_marker(dut):
    """A packet of tick 11 closes after the marker of tick 10 but before the build for 10 is
    picked. That build reads the sequence as of its marker and is acknowledged, and the
    tick-close for 11 must still list the core with the sequence after the packet."""
    bench = Bench(dut, seed=27)
    busy, peer, core = 9, 20, 3
    bench.cfg["sub_mask"] = (1 << busy) | (1 << peer)
    bench.cfg["tc_resend"] = 0
    bench.seq_ready_prob = 0.1
    await bench.start()

    # the build for the busy peer goes first and holds the pick back
    for c in range(bench.num_cores):
        bench.close_packet(c, busy)
    bench.close_packet(core, peer)
    bench.mark(10)
    bench.close_packet(core, peer)
    await bench.run(1500)
    closed = bench.seq[(core, peer)]
    assert closed == 2
    reads = [r for r in bench.seq_reads if r[1:3] == (core, peer)]
    first = [t for t in bench.tclose_log if t[1] == peer and t[2] == 10]
    assert len(first) == 1 and first[0][4] == {core: 1}, first
    busy_reads = [r[0] for r in bench.seq_reads if r[2] == busy]
    assert len(busy_reads) == bench.num_cores and reads and reads[0][0] > max(busy_reads), reads
    assert bench.peer_newest.get(peer) == 10 and not bench.ack_channel

    # no close in tick 11
    bench.mark(11)
    await bench.run(600)
    nxt = [t for t in bench.tclose_log if t[1] == peer and t[2] == 11]
    assert nxt and nxt[0][4] == {core: closed}, nxt
    assert bench.peer_req[peer][core] == closed
    bench.check()


@cocotb.test()
async def tclose_closes_between_ticks(dut):
    """Random closes with short ticks, so that packets of the next tick close before the build
    for the tick before is picked, with tick-closes and acknowledgments lost and late. After a
    last tick every peer must hold exactly the sequences as of its marker."""
    bench = Bench(dut, seed=28)
    peers = [2, 20, 41]
    bench.cfg["sub_mask"] = sum(1 << e for e in peers)
    bench.cfg["tc_resend"] = 120
    bench.seq_ready_prob = 0.3
    bench.seq_lat = (1, 6)
    bench.peer_delay = (3, 150)
    bench.ack_drop = 0.1
    bench.tclose_drop = 0.1
    await bench.start()
    rng = bench.rng
    for tick in range(1, 41):
        bench.mark(tick)
        for _ in range(rng.randint(0, 12)):
            bench.close_packet(rng.randrange(bench.num_cores), rng.choice(peers))
        await bench.run(rng.randint(10, 90))

    # a last tick with nothing lost
    bench.ack_drop = 0.0
    bench.tclose_drop = 0.0
    bench.mark(41)
    await bench.run(3000)
    assert all(bench.peer_newest.get(e) == 41 for e in peers), bench.peer_newest
    wrong = [(e, c, bench.peer_req[e].get(c, 0), bench.mark_seq[41].get((c, e), 0))
             for e in peers for c in range(bench.num_cores)
             if bench.peer_req[e].get(c, 0) != bench.mark_seq[41].get((c, e), 0)]
    assert not wrong, f"(peer, core, held, as of the marker): {wrong}"
    bench.check()


def restart_pair(bench, peer, on):
    """The resync unit's restart of a pair: the epoch moves as it begins, and the tick-close
    state of the peer is cleared before it ends."""
    bench.set_restarting(peer, on)
    if on:
        bench.set_pair(peer, 0, (bench.pair_epoch[peer] + 1) % 16)
    else:
        bench.newest[peer] = (0, 0)
        bench.newest_hist[peer].append((bench.now + 1, bench.newest[peer]))
        bench.newest_dirty = True
        bench.due[peer] = 0


@cocotb.test()
async def ctrl_old_run_dropped(dut):
    """SACK, NAK, SKIP_ACK, RNR, SKIP and TC_ACK to a peer, built before its pair restarts and
    held back by VC1 credits, never leave after the restart, with the old or the new epoch.
    Those to another peer leave as usual."""
    bench = Bench(dut, seed=41)
    bench.credits_init = (32, 0)
    peer, other = 7, 9
    await bench.start()
    bench.set_newest(peer, 300)
    for ptype in ("PKT_SACK", "PKT_NAK", "PKT_SKIP_ACK", "PKT_RNR"):
        bench.ctrl_item(ptype, peer, core=3, seq=13)
        bench.ctrl_item(ptype, other, core=3, seq=5)
    bench.skip_req(3, peer, 1)
    bench.skip_req(4, other, 2)
    await bench.run(40)
    assert not bench.ctrl_sent_log

    restart_pair(bench, peer, True)
    changed = bench.now
    bench.credit_init_left[1] = 16
    # items built while the restart runs are of the old run too
    bench.ctrl_item("PKT_SACK", peer, core=5, seq=20)
    bench.skip_req(6, peer, 4)
    await bench.run(150)
    restart_pair(bench, peer, False)
    bench.set_pair(peer, 1)
    await bench.run(200)

    late = [(t, name) for t, name, d, _ in bench.ctrl_sent_log if d == peer and t > changed]
    assert not late, late
    others = sorted(name for _, name, d, _ in bench.ctrl_sent_log if d == other)
    assert others == sorted(["PKT_SACK", "PKT_NAK", "PKT_SKIP_ACK", "PKT_RNR", "PKT_SKIP"]), others
    bench.check()


@cocotb.test()
async def tclose_held_while_restarting(dut):
    """No tick-close build starts for a pair while it restarts, since its send contexts are
    rewritten one at a time. A tick-close finished before the restart and held back by VC1
    credits is dropped unsent. After the restart it is built again from reads made then."""
    bench = Bench(dut, seed=42)
    bench.credits_init = (32, 0)
    peer = 40
    bench.cfg["sub_mask"] = 1 << peer
    bench.cfg["tc_resend"] = 100
    await bench.start()
    for c in range(bench.num_cores):
        bench.close_packet(c, peer)
    bench.mark(18277)
    await bench.run(120)
    assert {r[1] for r in bench.seq_reads if r[2] == peer} == set(range(bench.num_cores))
    assert not bench.tclose_log

    # the finished one is dropped, and a new tick during the restart waits
    restart_pair(bench, peer, True)
    changed = bench.now
    bench.credit_init_left[1] = 16
    await bench.run(20)
    bench.mark(18278)
    await bench.run(300)
    during = [r for r in bench.seq_reads if r[2] == peer and r[0] >= changed]
    assert not during, during[:4]
    assert not [t for t in bench.tclose_log if t[1] == peer], bench.tclose_log

    restart_pair(bench, peer, False)
    ended = bench.now
    bench.set_pair(peer, 1)
    await bench.run(400)
    sent = [t for t in bench.tclose_log if t[1] == peer]
    assert sent and min(t[0] for t in sent) > ended, sent
    reads = [r for r in bench.seq_reads if r[2] == peer and r[0] > ended]
    assert {r[1] for r in reads} == set(range(bench.num_cores)), len(reads)
    assert sent[0][2] == 18278, sent
    bench.check()
