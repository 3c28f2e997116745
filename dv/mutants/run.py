#!/usr/bin/env python3
"""Run the mutants of mutants.csv, each on its own copy of the repository."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "mutants.csv"
MOVED = HERE / "moved.csv"
DOC = ROOT / "doc" / "mutants.rst"
WORK = ROOT / "build" / "mutants"
MAX_WAIVERS = 2
DOC_MARKER = ".. results table, written by dv/mutants/run.py --doc"

# rows with a proof and the longest tests start first
WEIGHT = {"test_send": 5, "test_assembler": 2, "test_mcast": 2, "test_reorder": 2,
          "test_ecc_ram": 2}

# outcomes that count as a pass
PASSING = {"killed", "equivalent"}


def read_table():
    with table_path.open(newline="") as handle:
        reader = csv.DictReader(handle)
        return reader.fieldnames, list(reader)


def write_status(results):
    """Change the status column of the rows that were run, and nothing else."""
    with lock:
        fields, rows = read_table()
        for row in rows:
            if row["id"] in results:
                row["status"] = results[row["id"]]
        with table_path.open("w", newline="") as handle:
            writer = csv.DictWriter(handle, fieldnames=fields, lineterminator="\n")
            writer.writeheader()
            writer.writerows(rows)


lock = threading.Lock()
table_path = TABLE


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc", ".pytest_cache")
    shutil.copytree(ROOT, target, ignore=ignore, symlinks=True)


def texts(row):
    """The row's old and new text, then those of the same fault after renames (moved.csv)."""
    pairs = [(row["old"], row["new"])]
    if MOVED.exists():
        with MOVED.open(newline="") as handle:
            pairs += [(moved["old"], moved["new"]) for moved in csv.DictReader(handle)
                      if moved["id"] == row["id"]]
    return pairs


def find_line(row, copy):
    """The file, line and new text of a row: its own line, else the one place of its old text
    in its file, else the one place among the files of its unit's folder, where a split may
    have moved it; then the same for each renamed text of the row."""
    path = copy / row["file"]
    number = int(row["line"])
    for old, new in texts(row):
        if path.exists():
            lines = path.read_text().splitlines()
            if number <= len(lines) and lines[number - 1].strip() == old:
                return path, number, new
            places = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
            if len(places) == 1:
                return path, places[0], new
            if places:
                continue
        places = []
        for other in sorted(path.parent.rglob("*.sv")):
            places += [(other, index + 1) for index, line in enumerate(other.read_text().splitlines())
                       if line.strip() == old]
        if len(places) == 1:
            return (*places[0], new)
    return None, 0, None


def apply(row, copy):
    """Write the row's new text in the copy; returns where, or None when the line is gone."""
    path, number, text = find_line(row, copy)
    if path is None:
        return None
    name = path.relative_to(copy)
    gold = copy / "build" / "gold" / "rtl"
    if gold.exists():
        shutil.rmtree(gold)
    shutil.copytree(copy / "rtl", gold)
    lines = path.read_text().splitlines(keepends=True)
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + text + "\n"
    path.write_text("".join(lines))
    return f"{name}:{number}"


def outcome(returncode, report, output):
    """Read the pytest result: a failed build or a broken bench is no kill."""
    if returncode == 0:
        return "survived"
    if not report.exists():
        return "error"
    text = output
    for case in ElementTree.parse(report).getroot().iter("testcase"):
        for failure in list(case.findall("failure")) + list(case.findall("error")):
            text += (failure.get("message") or "") + (failure.text or "")
    if re.search(r"^>\s+runner\.build\(", text, re.M):
        return "no-build"
    if re.search(r"no test ran|ModuleNotFoundError|ImportError|SyntaxError", text):
        return "error"
    if returncode == 1:
        return "killed"
    return "error"


def prove(row, copy, timeout):
    """Run the row's proof in the mutated copy, where build/gold/rtl holds the unmutated RTL.
    A yosys script (.ys) passes when its equiv_status -assert passes, an eqy script on PASS."""
    script = copy / row["proof"]
    if not script.exists():
        return "error"
    if script.suffix == ".ys":
        command = ["yosys", "-q", "-l", str(copy / "build" / "proof.log"), "-s", str(script)]
    else:
        command = ["eqy", "-f", "-j", "2", "-d", str(copy / "build" / "eqy"), str(script)]
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out"
    (copy / "build" / "proof.out").write_text(result.stdout + result.stderr)
    if script.suffix == ".ys":
        log = (copy / "build" / "proof.log").read_text(errors="replace")
        if result.returncode == 0 and "Equivalence successfully proven!" in log:
            return "equivalent"
        return "survived"
    if result.returncode == 0 and "PASS" in result.stdout:
        return "equivalent"
    return "survived"


def run_one(row, args):
    copy = WORK / row["id"]
    started = time.monotonic()
    copy_tree(copy)
    (copy / "build").mkdir()
    place = apply(row, copy)
    if place is None:
        return "line gone", 0.0, f"{row['file']}:{row['line']}"

    build = copy / "build"
    env = dict(os.environ, THR_BUILD=str(build), PYTHONDONTWRITEBYTECODE="1")
    env.pop("COCOTB_TEST_FILTER", None)
    if row.get("cases"):
        env["COCOTB_TEST_FILTER"] = row["cases"]
    report = build / "pytest.xml"
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-x",
               f"--junitxml={report}", row["test"]]

    # own process group, so a time-out stops the simulator too
    process = subprocess.Popen(command, cwd=copy, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=args.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        (build / "pytest.log").write_text(output)
        return "time-out", time.monotonic() - started, place
    (build / "pytest.log").write_text(output)

    status = outcome(process.returncode, report, output)
    if status == "survived" and row.get("proof"):
        status = prove(row, copy, args.timeout)
    return status, time.monotonic() - started, place


def verdict(row, status):
    if status in PASSING:
        return "passed"
    if status == "survived" and row.get("waiver"):
        return "passed"
    return "failed"


def rst_table(rows):
    header = ["Id", "Unit", "Class", "Operator", "Test", "Result"]
    body = []
    notes = []
    for row in rows:
        unit = "timer_wheel" if "timer_wheel" in row["file"] else row["file"].split("/")[1]
        result = row["status"]
        if result == "survived" and row.get("waiver"):
            result = "waived"
            notes.append(f"* {row['id']} is waived. {row['waiver']}")
        test = "``" + row["test"].split("/")[-1] + "``"
        if row.get("cases"):
            test += " (filtered)"
        body.append([row["id"], unit, row["class"], row["operator"], test, result])
    widths = [max(len(line[i]) for line in body + [header]) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip() for line in body]
    lines.append(rule)
    if notes:
        lines += [""] + notes
    return "\n".join(lines) + "\n"


def write_doc(rows):
    text = DOC.read_text()
    if DOC_MARKER not in text:
        raise SystemExit(f"{DOC.name} has no line '{DOC_MARKER}'")
    head = text.split(DOC_MARKER)[0]
    DOC.write_text(head + DOC_MARKER + "\n\n" + rst_table(rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to run, all by default")
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1200, help="wall clock per mutant (s)")
    parser.add_argument("--no-record", action="store_true", help="leave the status column")
    parser.add_argument("--table", type=Path, default=TABLE, help=argparse.SUPPRESS)
    parser.add_argument("--doc", action="store_true",
                        help="write the results table of the documentation and stop")
    parser.add_argument("--where", action="store_true",
                        help="print where each row's old text stands now, and stop")
    args = parser.parse_args()

    global table_path
    table_path = args.table
    fields, rows = read_table()
    waived = [row["id"] for row in rows if row.get("waiver")]
    if len(waived) > MAX_WAIVERS:
        raise SystemExit(f"{len(waived)} waivers, at most {MAX_WAIVERS} are allowed")
    if args.doc:
        write_doc(rows)
        return 0
    if args.where:
        gone = 0
        for row in rows:
            path, number, _ = find_line(row, ROOT)
            place = f"{path.relative_to(ROOT)}:{number}" if path else "line gone"
            gone += path is None
            print(f"{row['id']}  {row['file']}:{row['line']}  {place}")
        return 1 if gone else 0

    chosen = [row for row in rows if not args.ids or row["id"] in args.ids]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing:
        raise SystemExit("no such rows: " + " ".join(sorted(missing)))
    chosen.sort(key=lambda row: (not row.get("proof"),
                                 -max([w for k, w in WEIGHT.items() if k in row["test"]] or [1])))

    WORK.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    results = {}
    counts = {"passed": 0, "failed": 0}

    def task(row):
        status, seconds, place = run_one(row, args)
        word = verdict(row, status)
        with lock:
            results[row["id"]] = status
            counts[word] += 1
            print(f"{row['id']}  {status:10}  {word:6}  {seconds:5.0f} s  "
                  f"{place}  {row['operator']}", flush=True)
        if not args.no_record:
            write_status({row["id"]: status})

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for future in [pool.submit(task, row) for row in chosen]:
            future.result()

    minutes = (time.monotonic() - started) / 60
    print(f"{len(chosen)} mutants in {minutes:.1f} min with -j {args.jobs}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
