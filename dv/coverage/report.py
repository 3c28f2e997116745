"""Merge Verilator coverage data and print line, branch and cover-point figures per RTL file."""

import argparse
import collections
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
FIELD = re.compile(r"\x01(\w+)\x02([^\x01]*)")


def read_points(path):
    points = []
    for raw in path.read_text().splitlines():
        if not raw.startswith("C '"):
            if raw.startswith("#") or not raw.strip():
                continue
            raise SystemExit(f"{path}: unparsed line {raw[:60]!r}")
        body, _, count = raw[3:].rpartition("' ")
        fields = dict(FIELD.findall("\x01" + body if not body.startswith("\x01") else body))
        if "f" not in fields or "t" not in fields:
            raise SystemExit(f"{path}: point without file or type: {raw[:60]!r}")
        points.append((fields, int(count)))
    return points


def span(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def function_lines(path, function):
    text = path.read_text().splitlines()
    start = next((i for i, line in enumerate(text, 1)
                  if re.search(rf"\bfunction\b.*\b{function}\s*\(", line)), None)
    if start is None:
        raise SystemExit(f"{path}: no function {function} to exclude")
    end = next(i for i, line in enumerate(text, 1) if i > start and "endfunction" in line)
    return set(range(start, end + 1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", type=Path, help="folder of per-run coverage files")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()

    # the data must come from a whole make test that passed; the figures of a failed run are
    # printed, and the report fails
    status = args.data / "exit"
    if not status.exists():
        raise SystemExit(f"{status} missing: the test run did not finish")
    exit_code = status.read_text().strip()
    runs = sorted(args.data.glob("*.dat"))
    if not runs:
        raise SystemExit(f"no coverage data in {args.data}")

    # merge and annotate with Verilator's own tool
    args.out.mkdir(parents=True, exist_ok=True)
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(r) for r in runs], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    excluded, excluded_lines = [], collections.defaultdict(set)
    for raw in (Path(__file__).parent / "exclusions.txt").read_text().splitlines():
        if raw.strip() and not raw.startswith("#"):
            pattern, _, reason = raw.partition(" ")
            if not reason.strip():
                raise SystemExit(f"exclusion without a reason: {raw}")
            name, _, function = pattern.partition(":")
            if function:
                excluded_lines[name] |= function_lines(ROOT / name, function)
            else:
                excluded.append(name)

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(collections.Counter)
    covers = collections.Counter()
    seen = set()
    for fields, count in read_points(merged):
        path = Path(fields["f"]).resolve()
        try:
            name = str(path.relative_to(ROOT))
        except ValueError:
            continue
        if not name.startswith("rtl/") or any(fnmatch.fnmatch(name, p) for p in excluded):
            continue
        seen.add(name)
        kind = fields["t"]
        if int(fields["l"]) in excluded_lines[name]:
            continue
        if kind == "line":
            for line in span(fields.get("S", fields["l"])) - excluded_lines[name]:
                lines[name][line] = max(lines[name].get(line, 0), count)
        elif kind == "branch":
            branches[name][(fields["l"], fields.get("n"), fields.get("o"))] += count
        elif kind == "user":
            covers[(name, int(fields["l"]), fields.get("o", "?"))] += count
        else:
            raise SystemExit(f"unknown point type {kind} in {name}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    totals = [0, 0, 0, 0]
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    print(f"{'file':44} {'lines':>13} {'branches':>13}")
    for name in sorted(set(lines) | set(branches)):
        row = [sum(1 for c in lines[name].values() if c), len(lines[name]),
               sum(1 for c in branches[name].values() if c), len(branches[name])]
        unit = name.split("/")[1]
        for i in range(4):
            totals[i] += row[i]
            units[unit][i] += row[i]
        print(f"{name:44} {percent(row[0], row[1]):6.1f}% {row[1]:5} {percent(row[2], row[3]):6.1f}% {row[3]:5}")
    print()
    for unit, row in sorted(units.items()):
        print(f"{unit:44} {percent(row[0], row[1]):6.1f}% {row[1]:5} {percent(row[2], row[3]):6.1f}% {row[3]:5}")
    line_pct, branch_pct = percent(totals[0], totals[1]), percent(totals[2], totals[3])
    print(f"{'total':44} {line_pct:6.1f}% {totals[1]:5} {branch_pct:6.1f}% {totals[3]:5}")

    absent = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").rglob("*.sv")
                    if str(path.relative_to(ROOT)) not in seen
                    and not any(fnmatch.fnmatch(str(path.relative_to(ROOT)), p) for p in excluded))
    for name in absent:
        print(f"{name:44} not in the data")

    # every cover point with its hits, in build/coverage/report/covers.txt as well
    missed = sorted(key for key, count in covers.items() if not count)
    listing = [f"{count:10} {name}:{line} {point}" for (name, line, point), count in sorted(covers.items())]
    (args.out / "covers.txt").write_text("\n".join(listing) + "\n")
    print(f"\ncover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name, line, point in missed:
        print(f"  not hit: {name}:{line} {point}")

    failed = False
    if exit_code != "0":
        print(f"the test run failed (exit {exit_code}), so these figures are not accepted")
        failed = True
    if absent:
        print(f"{len(absent)} RTL files have no coverage data and no exclusion")
        failed = True
    if line_pct < args.target or branch_pct < args.target:
        print(f"coverage below the {args.target:.0f}% target")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
