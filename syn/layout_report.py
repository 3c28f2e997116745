#!/usr/bin/env python3
"""Reads the reports of a layout run into rows of the README's results table.

usage: syn/layout_report.py WORK_HOME VARIANT [COMMIT]

Exits 1 when a figure misses its target, when a report, a corner of
CORNERS in syn/config.mk or the GDS cannot be found, or when a line of a
report cannot be read.
"""

import json
import re
import sys
from pathlib import Path

TARGET = "`make pnr`"


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return path.read_text()


def config_corners():
    path = Path(__file__).with_name("config.mk")
    match = re.search(r"^export CORNERS\s*=\s*(.+)$", read(path), re.MULTILINE)
    if not match:
        raise Missing(f"no CORNERS in {path}")
    return match[1].split()


def corner_figures(text, path, corners):
    slacks = {}
    unrouted = None
    for line in text.splitlines():
        match = re.fullmatch(r"(setup|hold) (\S+) (-?[0-9.]+(?:[eE][-+]?[0-9]+)?)", line.strip())
        if match:
            slack = float(match[3])
            # a corner with no timed path reports a slack far beyond any period
            if abs(slack) >= 1e6:
                raise Missing(f"no timed path for {match[1]} at corner {match[2]} in {path}")
            slacks[(match[1], match[2])] = slack
            continue
        match = re.fullmatch(r"unrouted nets (\d+)", line.strip())
        if match:
            unrouted = int(match[1])
            continue
        if line.strip():
            raise Missing(f"unread line in {path}: {line.strip()}")
    for kind in ("setup", "hold"):
        for corner in corners:
            if (kind, corner) not in slacks:
                raise Missing(f"no {kind} slack for corner {corner} in {path}")
    if unrouted is None:
        raise Missing(f"no unrouted net count in {path}")
    return slacks, unrouted


def drc_count(text, path):
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type"):
            count += 1
        elif line.strip() and not re.match(r"\s+(srcs:|bbox = |comment)", line):
            raise Missing(f"unread line in {path}: {line.strip()}")
    return count


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return metrics[key]


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit(__doc__.strip())
    work = Path(sys.argv[1])
    variant = sys.argv[2]
    commit = sys.argv[3] if len(sys.argv) == 4 else "the netlist of this run"
    reports = work / "reports" / "asap7" / "thr_top" / variant
    logs = work / "logs" / "asap7" / "thr_top" / variant

    try:
        corner_path = reports / "6_layout.rpt"
        corners = config_corners()
        slacks, unrouted = corner_figures(read(corner_path), corner_path, corners)
        drc_path = reports / "5_route_drc.rpt"
        drc = drc_count(read(drc_path), drc_path)
        gds_path = work / "results" / "asap7" / "thr_top" / variant / "6_final.gds"
        if not gds_path.is_file() or gds_path.stat().st_size == 0:
            raise Missing(f"no GDS {gds_path}")
        json_path = logs / "6_report.json"
        try:
            metrics = json.loads(read(json_path))
        except json.JSONDecodeError as error:
            raise Missing(f"{json_path} does not parse: {error}") from error
        area = float(metric(metrics, "finish__design__instance__area", json_path))
        utilization = float(metric(metrics, "finish__design__instance__utilization", json_path))
    except Missing as error:
        print(f"layout report: {error}")
        return 1

    setup = [slacks[("setup", corner)] for corner in corners]
    hold = [slacks[("hold", corner)] for corner in corners]
    names = " / ".join(corners)
    rows = [
        (f"Layout size, {commit}: setup slack, {names} corner", "0 ps or more",
         " / ".join(f"{value:,.1f} ps" for value in setup), min(setup) >= 0),
        (f"Layout size, {commit}: hold slack, {names} corner", "0 ps or more",
         " / ".join(f"{value:,.1f} ps" for value in hold), min(hold) >= 0),
        (f"Layout size, {commit}: design-rule violations after detailed route", "0",
         f"{drc:,}", drc == 0),
        (f"Layout size, {commit}: unrouted nets", "0", f"{unrouted:,}", unrouted == 0),
        (f"Layout size, {commit}: cell area and utilization", "reported",
         f"{area:,.0f} um2, {100 * utilization:.1f}%", True),
    ]

    for item, target, result, met in rows:
        mark = "" if met else " (missed)"
        print(f"| {item} | {target} | {result}{mark} | {TARGET} |")
    missed = [item for item, _, _, met in rows if not met]
    if missed:
        print(f"layout report: {len(missed)} figures miss their targets")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
