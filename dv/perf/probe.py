"""Read the utilisation monitor bound into each thr_top of the pair testbench."""

HANDSHAKES = [
    ("ing lane 0", "u_ing0"), ("ing lane 1", "u_ing1"),
    ("copy lane 0", "u_copy0"), ("copy lane 1", "u_copy1"),
    ("slot valid/take", "u_slot"), ("row_wr", "u_row_wr"), ("desc_wr", "u_desc_wr"),
    ("close", "u_close"), ("newq", "u_newq"), ("retxq", "u_retxq"),
    ("rd_req", "u_rd_req"), ("rd_info", "u_rd_info"), ("rd_flit", "u_rd_flit"),
    ("ack", "u_ack"), ("ctrl", "u_ctrl"), ("adm", "u_adm"),
    ("rx ev lane 0", "u_rx_ev0"), ("rx ev lane 1", "u_rx_ev1"), ("m_axis", "u_m_axis"),
]
COUNTERS = {
    "u_ev": 4,
    "u_pkt": 3,
    "u_link": 6,
}


def _words(handle, n):
    value = int(handle.value)
    return [(value >> (32 * k)) & 0xFFFFFFFF for k in range(n)]


def read_counter(handle, n):
    """The n 32-bit counts of one thr_perf_ctr, category 0 first."""
    return _words(handle.count, n)


def snapshot(top):
    """All counts of the monitor in one thr_top instance."""
    mon = top.u_perf
    snap = {inst: read_counter(getattr(mon, inst).u_ctr, 4) for _, inst in HANDSHAKES}
    for inst, n in COUNTERS.items():
        snap[inst] = read_counter(getattr(mon, inst), n)
    return snap


def delta(start, end):
    return {k: [(e - s) & 0xFFFFFFFF for s, e in zip(start[k], end[k])] for k in end}


def table(d, cycles, cores):
    """Per-interface fractions of cycles: valid and ready, valid only, ready only, neither."""
    lines = [f"{'interface':<16} {'v&r':>6} {'v&!r':>6} {'!v&r':>6} {'!v&!r':>6}"]
    ev = d["u_ev"]
    lines.append(f"{'ev (per port)':<16} " + " ".join(f"{c / (cycles * cores):6.3f}" for c in ev))
    for name, inst in HANDSHAKES:
        lines.append(f"{name:<16} " + " ".join(f"{c / cycles:6.3f}" for c in d[inst]))
    data, ctrl, last, idle_nocred, idle_cred, rx = d["u_link"]
    pkts, events, markers = d["u_pkt"]
    lines.append(f"link tx: data {data / cycles:.3f}, control {ctrl / cycles:.3f}, "
                 f"idle without VC0 credit {idle_nocred / cycles:.3f}, idle with credit "
                 f"{idle_cred / cycles:.3f}, packets {last / cycles:.3f}; link rx {rx / cycles:.3f}")
    lines.append(f"packets closed {pkts} ({pkts / cycles:.3f}/cycle), events per packet "
                 f"{events / max(1, pkts):.2f}, markers {markers}")
    return "\n".join(lines)
