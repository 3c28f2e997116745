"""Run order of the suite on several workers (make test, make test-team)."""

# the two top-level builds take longest, so a short test of each size starts them first;
# the unit tests run while they build and the top-level tests follow, each group longest
# first by SECONDS, then in the order of these lists
BUILD_FIRST = ["top/test_top.py::test_top_full_size", "top/test_top.py::test_top_reset_layout"]

UNIT_ORDER = ["resync/", "send/", "ingress/", "common/", "rxpath/", "reorder/", "regs/", "tx/",
              "rx/", "mcast/", "timer_wheel/", "assembler/", "network/"]

TOP_ORDER = ["test_top_basic.py", "test_top_recovery.py", "test_top_corner.py",
             "test_top_model_cases.py", "test_top.py::test_top_basic_layout", "test_top_goodput.py",
             "test_top_perf.py", "test_top_fail.py", "test_top_ecc.py", "test_top.py"]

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

    # xdist hands each worker two tests at the start, so the second build goes third, on
    # another worker, and the shortest unit test waits behind the first build
    units = [i for i, item in enumerate(items) if rank(item.nodeid)[0] == 1]
    if len(items) > 3 and rank(items[1].nodeid)[0] == 0 and units:
        items.insert(1, items.pop(units[-1]))
