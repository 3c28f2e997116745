#!/usr/bin/env python3
import re
import sys
from collections import defaultdict
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
WNS = re.compile(r"^wns (-?[\d.]+)$", re.MULTILINE)


def register(pin):
    name = re.sub(r"/[A-Z]+\d*$", "", pin)
    name = re.sub(r"\$_\w+$", "", name)
    return re.sub(r"\[\d+\]", "[]", name)


def unit(name):
    return name.split("/", 1)[0] if "/" in name else "(ports)"


def main():
    folder = Path(sys.argv[1])
    wns_match = WNS.search((folder / "wns.rpt").read_text())
    if not wns_match:
        sys.exit("no wns line in wns.rpt")
    wns = float(wns_match.group(1))

    groups = defaultdict(lambda: [0, 0.0])
    units = defaultdict(lambda: [0, 0.0])
    parsed = 0
    for line in (folder / "violators.rpt").read_text().splitlines():
        if not line.startswith("Endpoint"):
            continue
        match = ENDPOINT.match(line)
        if not match:
            sys.exit(f"unparsed line: {line}")
        parsed += 1
        end, slack, start = match.group(1), float(match.group(2)), match.group(3)
        for table, key in ((units, unit(end)), (groups, (register(start), register(end)))):
            table[key][0] += 1
            table[key][1] = min(table[key][1], slack)

    # an empty report beside a negative wns means the report failed
    if wns < 0 and parsed == 0:
        sys.exit(f"wns is {wns} but violators.rpt lists no endpoint")

    print(f"failing endpoints: {parsed}, worst slack {wns:.0f} ps")
    if parsed:
        print(f"{'unit':<16} {'endpoints':>9} {'worst ps':>9}")
        for name, (count, worst) in sorted(units.items(), key=lambda item: item[1][1]):
            print(f"{name:<16} {count:>9} {worst:>9.0f}")
    print()
    print(f"{'worst ps':>9} {'ends':>5}  start -> end")
    for (start, end), (count, worst) in sorted(groups.items(), key=lambda item: item[1][1]):
        print(f"{worst:>9.0f} {count:>5}  {start} -> {end}")


if __name__ == "__main__":
    main()
