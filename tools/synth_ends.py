#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

WNS = re.compile(r"^wns (-?[\d.]+)$", re.MULTILINE)
START = re.compile(r"^Startpoint (\S+?),? ")
ARRIVAL = re.compile(r"^\s+(-?[\d.]+)\s+arrival at (\S+)")
SLACK = re.compile(r"^\s+(-?[\d.]+)\s+slack")


def register(pin):
    name = re.sub(r"/[A-Z]+\d*$", "", pin)
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"\[\d+\]", "[]", name)


def unit(name):
    return name.split("/", 1)[0] if "/" in name else "(ports)"


def paths(text):
    start = end = arrival = None
    for line in text.splitlines():
        if line.startswith("Startpoint"):
            match = START.match(line)
            if not match:
                sys.exit(f"unparsed line: {line}")
            start, end, arrival = match.group(1), None, None
        elif "arrival at" in line:
            match = ARRIVAL.match(line)
            if not match:
                sys.exit(f"unparsed line: {line}")
            arrival, end = float(match.group(1)), match.group(2)
        elif "slack" in line and start:
            match = SLACK.match(line)
            if not match or end is None:
                sys.exit(f"unparsed line: {line}")
            yield start, end, arrival, float(match.group(1))
            start = None


def main():
    folder = Path(sys.argv[1])
    wns_match = WNS.search((folder / "wns.rpt").read_text())
    if not wns_match:
        sys.exit("no wns line in wns.rpt")
    wns = float(wns_match.group(1))
    endpoints = sum(1 for line in (folder / "violators.rpt").read_text().splitlines()
                    if line.startswith("Endpoint"))

    groups = defaultdict(lambda: [0, 0.0, 0.0])
    units = defaultdict(lambda: [0, 0.0])
    parsed = 0
    for start, end, arrival, slack in paths((folder / "violator_paths.rpt").read_text()):
        parsed += 1
        for table, key in ((units, unit(end)), (groups, (register(start), register(end)))):
            table[key][0] += 1
            if slack < table[key][1]:
                table[key][1] = slack
                if table is groups:
                    table[key][2] = arrival

    # an empty report beside a negative wns means the report failed
    if parsed != endpoints or (wns < 0 and parsed == 0):
        sys.exit(f"wns {wns}, {endpoints} failing endpoints, {parsed} failing paths read")

    print(f"failing endpoints: {parsed}, worst slack {wns:.0f} ps")
    if parsed:
        print(f"{'unit':<16} {'endpoints':>9} {'worst ps':>9}")
        for name, (count, worst) in sorted(units.items(), key=lambda item: item[1][1]):
            print(f"{name:<16} {count:>9} {worst:>9.0f}")
    print()
    print(f"{'slack ps':>9} {'arrival':>8} {'ends':>5}  start -> end")
    for (start, end), (count, worst, arrival) in sorted(groups.items(), key=lambda item: item[1][1]):
        print(f"{worst:>9.0f} {arrival:>8.0f} {count:>5}  {start} -> {end}")


if __name__ == "__main__":
    main()
