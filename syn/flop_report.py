#!/usr/bin/env python3
"""Flip-flops and cell area of a synthesized netlist, grouped by instance path"""

import collections
import re
import sys

from netlist import NetlistError, kept_instances, leaf_cells, read_modules
from synth_report import read_stat


def fail(message):
    print(f"flop report: {message}")
    sys.exit(1)


def fold_indices(name):
    """Fold the bit and entry indices of a register, but not those of generate blocks"""
    parts = name.split(".")
    return ".".join(part if part.startswith("g_") else re.sub(r"\[\d+\]", "[]", part)
                    for part in parts)


def main():
    if len(sys.argv) != 6:
        fail("usage: flop_report.py TOP NETLIST SYNTH_STAT DEPTH ROWS")
    top, netlist_path, stat_path = sys.argv[1:4]
    depth, rows = int(sys.argv[4]), int(sys.argv[5])

    # Take the area of each cell type from the flow's statistics
    cells, cell_areas, stat_area, _ = read_stat(stat_path, top)
    unit_area = {name: cell_areas[name] / count for name, count in cells.items() if count}

    # Walk the leaf cells of the kept hierarchy
    try:
        modules = read_modules(netlist_path)
        kept = kept_instances(modules, top)
        leaves = list(leaf_cells(modules, top))
    except NetlistError as error:
        fail(str(error))
    print(f"flop report: {top}, {len(modules)} modules in the netlist, {len(kept)} kept instances")

    # Count flip-flops by register name, and cells and flip-flops by kept instance
    counts = collections.Counter()
    instance_area = collections.Counter()
    instance_flops = collections.Counter()
    for path, cell_type, name in leaves:
        if cell_type not in unit_area:
            fail(f"cell type {cell_type} of {path}.{name} is not in {stat_path}")
        instance_area[path] += unit_area[cell_type]
        if not cell_type.startswith("DFF"):
            continue
        instance_flops[path] += 1
        register = re.sub(r"\$.*$", "", name)
        if re.fullmatch(r"_\d+_", register):
            register = "(unnamed)"
        counts[fold_indices(f"{path}.{register}" if path else register)] += 1
    if not counts:
        fail(f"{netlist_path} has no flip-flop")

    # Group the registers by the first levels of their instance path
    if depth > 0:
        grouped = collections.Counter()
        for name, count in counts.items():
            grouped[".".join(name.split(".")[:depth])] += count
        counts = grouped

    # Give the area of a group only where synthesis kept it as a module
    def below(group, totals):
        return sum(value for path, value in totals.items()
                   if path == group or path.startswith(group + "."))

    def group_area(group):
        return below(group, instance_area) if group in kept else None

    # Check the walk against the statistics
    total_area = sum(instance_area.values())
    if abs(total_area - stat_area) > 1e-3 * stat_area:
        fail(f"cells of the netlist sum to {total_area:.1f} um2, the statistics give {stat_area:.1f}")

    print(f"flop report: {sum(counts.values())} flip-flops, {total_area:.1f} um2 of cells")
    print(f"  {'flops':>7}  {'area um2':>10}  group")
    for name, count in counts.most_common(rows):
        area = group_area(name)
        area_text = f"{area:10.1f}" if area is not None else f"{'-':>10}"
        print(f"  {count:>7}  {area_text}  {name}")
    print("  (area - : the group was merged into its parent by synthesis, so its cells carry no path)")

    # List the kept instances with their kept submodules included
    if kept:
        print("flop report: kept instances, submodules included")
        print(f"  {'flops':>7}  {'area um2':>10}  instance")
        for path in sorted(kept):
            print(f"  {below(path, instance_flops):>7}  {below(path, instance_area):10.1f}  {path}")


if __name__ == "__main__":
    main()
