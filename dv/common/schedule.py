#!/usr/bin/env python3
"""Replay the per-test times of a junit report on N pytest-xdist workers in the run order of
dv/tests/conftest.py, and print the predicted wall time, the ten longest tests and what each
worker ran. A model of the load scheduler, not a measurement."""

import argparse
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT))

from dv.common.runner import declared_tests  # noqa: E402


def read_times(report):
    times = {}
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        module = case.get("classname").replace(".", "/") + ".py"
        times[f"{module}::{case.get('name')}"] = float(case.get("time"))
    return times


def build_of(nodeid):
    """The build folder an item shares with others, or None for a build of its own. The items
    of a split unit module (one a cocotb test of its folder) share the module's build."""
    if "/top/" in nodeid:
        return "top_pair_layout" if "_layout" in nodeid else "top_pair_full"
    item, _, param = nodeid.partition("[")
    folder = ROOT / "dv" / "tests" / Path(item.split("::")[0]).relative_to("dv/tests").parent
    names = {name for module in folder.glob("cocotb_*.py") for name in declared_tests(module)}
    return item if param.rstrip("]") in names else None


def collect(tests):
    result = subprocess.run([sys.executable, "-m", "pytest", "--collect-only", "-q",
                             "-p", "no:cacheprovider", tests], cwd=ROOT, capture_output=True,
                            text=True, check=True)
    return [line.strip() for line in result.stdout.splitlines() if "::" in line]


def replay(order, times, builds, builders, workers):
    """xdist load scheduling with --maxschedchunk 1: two items to each worker at the start, and
    one more each time a worker finishes one, so a worker holds the item it runs and the next.
    The first item of a shared build builds it, and the others wait for it. The report's first
    item of each build carried that build, so its own part counts as nothing."""
    pending = list(order)
    queues = [[pending.pop(0) for _ in range(min(2, len(pending)))] for _ in range(workers)]
    ready = {}
    ran = [[] for _ in range(workers)]
    finish = [None] * workers

    def start(worker, now):
        item = queues[worker][0]
        build = build_of(item)
        length = 0.0 if item in builders.values() else times.get(item, 0.0)
        if build and build not in ready:
            ready[build] = now + builds[build]
            length += builds[build]
        elif build:
            now = max(now, ready[build])
        finish[worker] = now + length
        ran[worker].append((item, now, finish[worker]))

    for worker in range(workers):
        if queues[worker]:
            start(worker, 0.0)
    while any(end is not None for end in finish):
        worker = min((w for w in range(workers) if finish[w] is not None), key=lambda w: finish[w])
        now = finish[worker]
        finish[worker] = None
        queues[worker].pop(0)
        if pending:
            queues[worker].append(pending.pop(0))
        if queues[worker]:
            start(worker, now)
    return max(items[-1][2] for items in ran if items), ran


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", type=Path)
    parser.add_argument("-n", "--workers", type=int, nargs="+", default=[4])
    parser.add_argument("--tests", default="dv/tests")
    parser.add_argument("--build", action="append", default=[], metavar="NAME=SECONDS",
                        help="build time of a shared top-level build; by default the time of "
                             "the first test of that build in the report")
    args = parser.parse_args()

    times = read_times(args.report)
    order = collect(args.tests)
    missing = [item for item in order if item not in times]
    if missing:
        print(f"{len(missing)} tests have no time in the report and count as 0 s:")
        for item in missing:
            print(f"  {item}")
    builders, builds = {}, {}
    for item in order:
        build = build_of(item)
        if build and build not in builds:
            builders[build] = item
            builds[build] = times.get(item, 0.0)
    for entry in args.build:
        name, _, seconds = entry.partition("=")
        builds[name] = float(seconds)

    print("ten longest tests in the report:")
    for item, seconds in sorted(times.items(), key=lambda pair: -pair[1])[:10]:
        print(f"  {seconds:7.0f} s  {item}")
    print(f"sum of test times {sum(times.values()):.0f} s, builds taken as "
          + ", ".join(f"{name} {seconds:.0f} s" for name, seconds in builds.items()))
    for workers in args.workers:
        total, ran = replay(order, times, builds, builders, workers)
        print(f"\n{workers} workers: {total:.0f} s ({total / 60:.1f} min) predicted")
        for index, items in enumerate(ran):
            busy = sum(end - start for _, start, end in items)
            last = items[-1][0] if items else "-"
            end = items[-1][2] if items else 0.0
            print(f"  worker {index}: {len(items)} tests, busy {busy:.0f} s, ends {end:.0f} s "
                  f"with {last}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
