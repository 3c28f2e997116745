#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^\s*module\s+\\?(\S+?)\s*[(#;]", re.MULTILINE)
INSTANCE = re.compile(r"^\s*\\?([A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?\\?\S+\s*\(", re.MULTILINE | re.DOTALL)


def modules(text):
    table = {}
    starts = list(MODULE.finditer(text))
    for match in starts:
        end = text.find("endmodule", match.start())
        if end < 0:
            sys.exit(f"module {match.group(1)} has no endmodule")
        table[match.group(1)] = text[match.start():end + len("endmodule")]
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("module")
    parser.add_argument("output")
    parser.add_argument("--box", nargs="*", default=[])
    args = parser.parse_args()

    table = modules(Path(args.netlist).read_text())
    if args.module not in table:
        sys.exit(f"{args.module} is not in {args.netlist}")
    for name in args.box:
        if name not in table:
            sys.exit(f"black box {name} is not in {args.netlist}")

    order = []
    pending = [args.module]
    while pending:
        name = pending.pop()
        if name in order:
            continue
        order.append(name)
        for match in INSTANCE.finditer(table[name]):
            child = match.group(1)
            if child in table and child not in args.box and child not in order:
                pending.append(child)

    Path(args.output).write_text("\n\n".join(table[name] for name in order) + "\n")
    print(" ".join(order))


if __name__ == "__main__":
    main()
