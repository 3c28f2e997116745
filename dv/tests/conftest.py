"""Run order of the suite on several workers (make test, make test-team)."""

# the two top-level builds take longest, so a short test of each size starts them first;
# the unit tests run while they build, longest first, and the top-level tests follow,
# longest first, in the order of their times in the last measured make test
BUILD_FIRST = ["top/test_top.py::test_top_full_size", "top/test_top.py::test_top_reset_layout"]

UNIT_ORDER = ["resync/", "send/", "ingress/", "common/", "rxpath/", "reorder/", "regs/", "tx/",
              "rx/", "mcast/", "timer_wheel/", "assembler/", "network/"]

TOP_ORDER = ["test_top_basic.py", "test_top_recovery.py", "test_top_corner.py",
             "test_top_model_cases.py", "test_top.py::test_top_basic_layout", "test_top_goodput.py",
             "test_top_perf.py", "test_top_fail.py", "test_top_ecc.py", "test_top.py"]


def rank(nodeid):
    for index, name in enumerate(BUILD_FIRST):
        if nodeid.endswith(name):
            return (0, index)
    if "/top/" not in nodeid:
        return (1, next((i for i, name in enumerate(UNIT_ORDER) if f"/{name}" in nodeid),
                        len(UNIT_ORDER)))
    return (2, next((i for i, name in enumerate(TOP_ORDER) if name in nodeid), len(TOP_ORDER)))


def pytest_collection_modifyitems(items):
    items.sort(key=lambda item: rank(item.nodeid))

    # xdist hands each worker two tests at the start, so the second build goes third, on
    # another worker, and the shortest unit test waits behind the first build
    units = [i for i, item in enumerate(items) if rank(item.nodeid)[0] == 1]
    if len(items) > 3 and rank(items[1].nodeid)[0] == 0 and units:
        items.insert(1, items.pop(units[-1]))
