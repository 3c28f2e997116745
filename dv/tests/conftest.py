"""Run order of the suite on several workers (make test, make test-team)."""

# the two top-level builds take longest, so a short test of each size starts them first;
# the unit tests run while they build, longest first, and the top-level tests follow, in the
# order of their times in the last measured make test
BUILD_FIRST = ["top/test_top.py::test_top_full_size", "top/test_top.py::test_top_reset_layout"]

UNIT_ORDER = ["resync/", "send/", "ingress/", "common/", "rxpath/", "reorder/", "regs/", "tx/",
              "rx/", "mcast/", "timer_wheel/", "assembler/", "network/"]

# top-level files of one long test each, longest first, then the files of many short ones
TOP_LONG = ["test_top_basic.py", "test_top_recovery.py", "test_top_corner.py",
            "test_top_model_cases.py", "test_top.py::test_top_basic_layout", "test_top_goodput.py",
            "test_top_perf.py"]
TOP_SHORT = ["test_top_fail.py", "test_top_ecc.py", "test_top.py"]

# short top-level tests after each long one
SHORT_BETWEEN = 2


def rank(nodeid):
    for index, name in enumerate(BUILD_FIRST):
        if nodeid.endswith(name):
            return (0, index)
    if "/top/" not in nodeid:
        return (1, next((i for i, name in enumerate(UNIT_ORDER) if f"/{name}" in nodeid),
                        len(UNIT_ORDER)))
    order = TOP_LONG + TOP_SHORT
    return (2, next((i for i, name in enumerate(order) if name in nodeid), len(order)))


def pytest_collection_modifyitems(items):
    items.sort(key=lambda item: rank(item.nodeid))

    # A worker that waits for a top-level build holds its next test as well, and both start
    # when the build is done, so two long top-level tests must not follow each other: each one
    # is followed by short ones.
    top = [item for item in items if rank(item.nodeid)[0] == 2]
    long_count = sum(1 for item in top if rank(item.nodeid)[1] < len(TOP_LONG))
    longs, shorts = top[:long_count], top[long_count:]
    spread = []
    for item in longs:
        spread.append(item)
        spread += shorts[:SHORT_BETWEEN]
        shorts = shorts[SHORT_BETWEEN:]
    items[len(items) - len(top):] = spread + shorts

    # xdist hands each worker two tests at the start, so the second build goes third, on
    # another worker, and the shortest unit test waits behind the first build
    units = [i for i, item in enumerate(items) if rank(item.nodeid)[0] == 1]
    if len(items) > 3 and rank(items[1].nodeid)[0] == 0 and units:
        items.insert(1, items.pop(units[-1]))
