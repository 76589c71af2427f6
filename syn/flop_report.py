#!/usr/bin/env python3
"""Flip-flops of a synthesized netlist, grouped by instance path"""

import collections
import re
import sys

FLOP_INSTANCE = re.compile(r"^\s*(DFF\w+)\s+(\S+)\s*\(")


def fail(message):
    print(f"flop report: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 5:
        fail("usage: flop_report.py TOP NETLIST DEPTH ROWS")
    top, netlist_path, depth, rows = sys.argv[1], sys.argv[2], int(sys.argv[3]), int(sys.argv[4])

    # Count flip-flop instances by register name
    counts = collections.Counter()
    try:
        with open(netlist_path, encoding="utf-8") as netlist_file:
            for line in netlist_file:
                match = FLOP_INSTANCE.match(line)
                if match is None:
                    continue
                name = match.group(2).lstrip("\\")
                name = re.sub(r"\$.*$", "", name)
                name = re.sub(r"\[\d+\]", "[]", name)
                if re.fullmatch(r"_\d+_", name):
                    name = "(unnamed)"
                counts[name] += 1
    except OSError as error:
        fail(f"cannot read {netlist_path}: {error}")
    if not counts:
        fail(f"{netlist_path} has no flip-flop")

    # Group the registers by the first levels of their instance path
    if depth > 0:
        grouped = collections.Counter()
        for name, count in counts.items():
            grouped[".".join(name.split(".")[:depth])] += count
        counts = grouped

    print(f"flop report: {top}, {sum(counts.values())} flip-flops")
    for name, count in counts.most_common(rows):
        print(f"  {count:>7}  {name}")


if __name__ == "__main__":
    main()
