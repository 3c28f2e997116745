"""Run order of the suite on several workers (make test, make test-team)."""

# the two top-level builds take longest, so a short test of each size starts them first;
# the unit tests run while they build and the top-level tests follow, each group longest
# first by SECONDS, then in the order of these lists
BUILD_FIRST = ["top/test_top.py::test_top_full_size", "top/test_top.py::test_top_reset_layout"]

UNIT_ORDER = ["resync/", "send/", "ingress/", "common/", "rxpath/", "reorder/", "regs/", "tx/",
              "rx/", "mcast/", "timer_wheel/", "assembler/", "network/"]

TOP_ORDER = ["test_top_basic.py", "test_top_recovery.py", "test_top_corner.py",
             "test_top_model_cases.py", "test_top.py::test_top_basic_layout", "test_top_goodput.py",
             "test_top_perf.py", "test_top_fail.py", "test_top_ecc.py", "test_top.py::test_top_restart",
             "test_top.py"]

# seconds of the longest items in the last measured make test (8 cores, six workers), where a
# module split into one item a cocotb test has its old time shared out evenly; an item not
# named here counts as shorter than all of them
SECONDS = {
    "top/test_top_model_cases.py::test_top_model_cases[": 258,
    "top/test_top_corner.py::test_top_corner[": 196,
    "top/test_top_basic.py::test_top_basic[": 125,
    "top/test_top_recovery.py::test_top_recovery": 401,
    "ingress/test_ingress.py::test_holdback": 332,
    "top/test_top_fail.py::test_top_fail[test_resync_second_reset]": 280,
    "top/test_top_goodput.py::test_top_goodput": 271,
    "top/test_top_ecc.py::test_top_ecc[test_ecc_double_bit_send_words]": 264,
    "top/test_top_ecc.py::test_top_ecc[test_ecc_double_bit_rx_ctx]": 261,
    "top/test_top_fail.py::test_top_fail[test_stream_failure]": 239,
    "top/test_top_fail.py::test_top_fail[test_ecc_single_bit]": 237,
    "top/test_top_fail.py::test_top_fail[test_resync_lost_conf]": 209,
    "top/test_top_perf.py::test_top_perf": 199,
    "top/test_top_fail.py::test_top_fail[test_policer]": 196,
    "top/test_top_fail.py::test_top_fail[test_resync_lost_ack]": 191,
    "top/test_top_ecc.py::test_top_ecc[test_ecc_double_bit_retx_data_rows]": 181,
    # measured alone with two workers, before the mends of their rules
    "top/test_top.py::test_top_rules[test_short_resets_mid_traffic]": 115,
    "top/test_top.py::test_top_rules[": 60,
    # measured alone, two at a time
    "top/test_top.py::test_top_rejoin[test_timeout_release_long_stall]": 127,
    "top/test_top.py::test_top_rejoin[test_timeout_release_after_stall]": 87,
}


def seconds(nodeid):
    return next((value for name, value in SECONDS.items() if name in nodeid), 0)


def rank(nodeid):
    for index, name in enumerate(BUILD_FIRST):
        if nodeid.endswith(name):
            return (0, 0, index)
    if "/top/" not in nodeid:
        return (1, -seconds(nodeid), next((i for i, name in enumerate(UNIT_ORDER)
                                           if f"/{name}" in nodeid), len(UNIT_ORDER)))
    return (2, -seconds(nodeid), next((i for i, name in enumerate(TOP_ORDER) if name in nodeid),
                                      len(TOP_ORDER)))


def pytest_collection_modifyitems(items):
    items.sort(key=lambda item: rank(item.nodeid))

    # the items of a split unit module share its build, so the first of each goes ahead of
    # the rest, and the workers build the units side by side instead of waiting on one
    units = [item for item in items if rank(item.nodeid)[0] == 1]
    seen, first, rest = set(), [], []
    for item in units:
        module = item.nodeid.split("[")[0]
        (rest if module in seen else first).append(item)
        seen.add(module)
    start = items.index(units[0]) if units else 0
    items[start:start + len(units)] = first + rest

    # xdist hands each worker two tests at the start, so the second build goes third, on
    # another worker, and two short unit tests wait behind the two builds
    builds = [item for item in items if rank(item.nodeid)[0] == 0]
    if len(builds) == 2 and items[:2] == builds and len(first) > 2:
        short = first[-2:]
        for item in short:
            items.remove(item)
        items.insert(1, short[0])
        items.insert(3, short[1])
